oc_l1.sv
