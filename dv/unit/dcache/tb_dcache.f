-f dv/tb/wh_tb_common.f
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv
rtl/if/wh_dcache_ld_if.sv
rtl/if/wh_dcache_st_if.sv
rtl/if/wh_dcache_head_if.sv
rtl/if/wh_ptw_if.sv
rtl/if/wh_flush_if.sv
rtl/if/wh_mem_if.sv
rtl/if/wh_axi_if.sv
rtl/if/wh_perf_if.sv
rtl/if/wh_csr_status_if.sv
-f rtl/common/wh_common.f
-f rtl/dcache/wh_dcache.f
-f rtl/biu/wh_biu.f
dv/assert/wh_dcache_chk.sv
dv/assert/wh_biu_chk.sv
dv/assert/wh_axi_async_bridge_chk.sv
dv/unit/common/tb_common_pkg.sv
dv/unit/biu/tb_axi_mem_pkg.sv
dv/unit/biu/tb_axi_mem.sv
dv/unit/dcache/tb_dcache_pkg.sv
dv/unit/dcache/tb_dcache.sv
