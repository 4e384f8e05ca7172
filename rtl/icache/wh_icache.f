// L1 instruction cache: package and modules (after rtl/pkg, rtl/if and rtl/common).
rtl/icache/wh_icache_pkg.sv
rtl/icache/wh_icache_data.sv
rtl/icache/wh_icache_tags.sv
rtl/icache/wh_icache_miss.sv
rtl/icache/wh_icache.sv
