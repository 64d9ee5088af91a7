oc_fifo_chk.sv
oc_rr_arb_chk.sv
oc_common_bind.sv
