rtl/icache/alp_icache_miss.sv
rtl/icache/alp_icache.sv
