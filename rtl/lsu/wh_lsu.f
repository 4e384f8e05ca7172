// Load-store unit (rtl/lsu), relative to the repository root. Needs the packages, the
// interfaces and the common cells of rtl/wh_core.f before it.
rtl/lsu/wh_lsu_pkg.sv
rtl/lsu/wh_lsu_lq.sv
rtl/lsu/wh_lsu_sq.sv
rtl/lsu/wh_lsu_sq_search.sv
rtl/lsu/wh_lsu_drain.sv
rtl/lsu/wh_lsu_order.sv
rtl/lsu/wh_lsu_ssp.sv
rtl/lsu/wh_lsu_pipe.sv
rtl/lsu/wh_lsu_wb.sv
rtl/lsu/wh_lsu_head.sv
rtl/lsu/wh_lsu.sv
