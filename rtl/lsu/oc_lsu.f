oc_lsu.sv
