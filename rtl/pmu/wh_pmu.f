// wh_pmu: performance monitor (relative to the repository root). Needs the packages and
// the interfaces.
rtl/pmu/wh_pmu_pkg.sv
rtl/pmu/wh_pmu_counter.sv
rtl/pmu/wh_pmu_topdown.sv
rtl/pmu/wh_pmu_restart.sv
rtl/pmu/wh_pmu.sv
