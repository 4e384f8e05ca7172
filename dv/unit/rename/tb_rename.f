-f dv/tb/wh_tb_common.f
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv
rtl/if/wh_decode_if.sv
rtl/if/wh_rob_alloc_if.sv
rtl/if/wh_iq_alloc_if.sv
rtl/if/wh_lsq_alloc_if.sv
rtl/if/wh_branch_if.sv
rtl/if/wh_flush_if.sv
rtl/if/wh_commit_if.sv
rtl/if/wh_csr_status_if.sv
rtl/if/wh_perf_if.sv
rtl/if/wh_ftq_read_if.sv
rtl/common/wh_prio_enc_multi.sv
rtl/common/wh_flop_array.sv
-f rtl/rename/wh_rename.f
dv/assert/wh_rename_chk.sv
dv/assert/wh_prio_enc_multi_chk.sv
dv/assert/wh_flop_array_chk.sv
+incdir+dv/unit/rename
dv/unit/rename/tb_rename_pkg.sv
dv/unit/rename/tb_rename_harness.sv
dv/unit/rename/tb_rename.sv
