-f dv/tb/wh_tb_common.f
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv
rtl/if/wh_icache_if.sv
rtl/if/wh_tlb_if.sv
rtl/if/wh_mem_if.sv
rtl/if/wh_flush_if.sv
rtl/if/wh_csr_status_if.sv
-f rtl/common/wh_common.f
-f rtl/icache/wh_icache.f
dv/assert/wh_icache_chk.sv
dv/assert/wh_ram_1p_chk.sv
dv/unit/common/tb_common_pkg.sv
dv/unit/icache/tb_icache.sv
