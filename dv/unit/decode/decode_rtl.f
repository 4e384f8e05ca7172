// Design sources under the decode-unit benches: packages, the interfaces the unit uses,
// the RAM wrapper and the unit itself.
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv
rtl/if/wh_fetch_if.sv
rtl/if/wh_decode_if.sv
rtl/if/wh_mpt_if.sv
rtl/if/wh_mop_feedback_if.sv
rtl/if/wh_ftq_read_if.sv
rtl/if/wh_flush_if.sv
rtl/if/wh_branch_if.sv
rtl/if/wh_csr_status_if.sv
rtl/if/wh_perf_if.sv
rtl/common/wh_ram_macro_pkg.sv
rtl/common/wh_ram_1r1w_macro.sv
rtl/common/wh_ram_1r1w.sv
-f rtl/decode/wh_decode.f
