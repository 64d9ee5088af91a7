oc_icache_chk.sv
oc_icache_miss_chk.sv
oc_fetch_chk.sv
oc_fetch_bind.sv
