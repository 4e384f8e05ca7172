-f dv/tb/wh_tb_common.f
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv
rtl/if/wh_branch_if.sv
rtl/if/wh_commit_if.sv
rtl/if/wh_csr_status_if.sv
rtl/if/wh_fetch_if.sv
rtl/if/wh_flush_if.sv
rtl/if/wh_ftq_read_if.sv
rtl/if/wh_icache_if.sv
rtl/if/wh_mem_if.sv
rtl/if/wh_mpt_if.sv
rtl/if/wh_perf_if.sv
rtl/if/wh_tlb_if.sv
-f rtl/common/wh_common.f
-f rtl/icache/wh_icache.f
-f rtl/frontend/wh_frontend.f
dv/assert/wh_icache_chk.sv
dv/assert/wh_ram_1p_chk.sv
dv/assert/wh_ram_1r1w_chk.sv
dv/assert/wh_fifo_sync_chk.sv
dv/assert/wh_frontend_chk.sv
dv/assert/wh_frontend_ftq_chk.sv
dv/assert/wh_frontend_align_chk.sv
dv/assert/wh_frontend_ibuf_chk.sv
dv/unit/common/tb_common_pkg.sv
dv/unit/frontend/tb_frontend.sv
