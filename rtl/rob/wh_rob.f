// wh_rob: reorder buffer and commit (relative to the repository root). Needs the
// packages, the interfaces (including rtl/if/wh_prf_read_if.sv) and the common cells.
rtl/rob/wh_rob_pkg.sv
rtl/rob/wh_rob_store.sv
rtl/rob/wh_rob_retire.sv
rtl/rob/wh_rob_tval.sv
rtl/rob/wh_rob_event.sv
rtl/rob/wh_rob_trace.sv
rtl/rob/wh_rob.sv
