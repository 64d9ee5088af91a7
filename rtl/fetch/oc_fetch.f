oc_icache.sv
oc_fetch.sv
