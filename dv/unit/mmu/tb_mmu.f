-f dv/tb/wh_tb_common.f
rtl/pkg/wh_cfg_pkg.sv
rtl/pkg/wh_isa_pkg.sv
rtl/pkg/wh_core_pkg.sv
rtl/if/wh_tlb_if.sv
rtl/if/wh_ptw_if.sv
rtl/if/wh_sfence_if.sv
rtl/if/wh_csr_status_if.sv
rtl/if/wh_perf_if.sv
-f rtl/common/wh_common.f
-f rtl/mmu/wh_mmu.f
dv/assert/wh_ram_1p_chk.sv
dv/assert/wh_mmu_chk.sv
dv/unit/common/tb_common_pkg.sv
+incdir+dv/unit/mmu
dv/unit/mmu/tb_mmu_pkg.sv
dv/unit/mmu/tb_mmu.sv
