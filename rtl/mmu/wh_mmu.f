// MMU: package and modules (after rtl/pkg, rtl/if and rtl/common).
rtl/mmu/wh_mmu_pkg.sv
rtl/mmu/wh_mmu_check.sv
rtl/mmu/wh_mmu_tlb.sv
rtl/mmu/wh_mmu_l2tlb.sv
rtl/mmu/wh_mmu_walker.sv
rtl/mmu/wh_mmu.sv
