// Scheduler (rtl/issue), relative to the repository root. Needs the packages, the
// interfaces and the common cells of rtl/wh_core.f before it.
rtl/issue/wh_issue_pkg.sv
rtl/issue/wh_issue_entry.sv
rtl/issue/wh_issue_alloc.sv
rtl/issue/wh_issue_ready_table.sv
rtl/issue/wh_issue_select.sv
rtl/issue/wh_issue_payload.sv
rtl/issue/wh_issue_wake.sv
rtl/issue/wh_issue.sv
