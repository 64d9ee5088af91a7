oc_l1_chk.sv
oc_l1_bind.sv
