oc_icache_pkg.sv
oc_fetch_pkg.sv
oc_icache_miss.sv
oc_icache.sv
oc_fetch.sv
