oc_reset_sync.sv
oc_fifo.sv
oc_rr_arb.sv
oc_ram_1rw.sv
oc_ram_1r1w.sv
