oc_alu.sv
oc_sfu.sv
oc_variant.sv
