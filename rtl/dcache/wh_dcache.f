// wh_dcache: L1 data cache (relative to the repository root). Needs the packages, the
// interfaces and the common cells (rtl/common/wh_common.f) before it.
rtl/dcache/wh_dcache_pkg.sv
rtl/dcache/wh_dcache_arrays.sv
rtl/dcache/wh_dcache_load.sv
rtl/dcache/wh_dcache_store.sv
rtl/dcache/wh_dcache_mshr.sv
rtl/dcache/wh_dcache_seq.sv
rtl/dcache/wh_dcache_wbb.sv
rtl/dcache/wh_dcache_aux.sv
rtl/dcache/wh_dcache_io.sv
rtl/dcache/wh_dcache.sv
