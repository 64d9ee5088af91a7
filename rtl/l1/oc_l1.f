oc_smem_array.sv
oc_l1_tags.sv
oc_l1_mshr.sv
oc_l1_serve.sv
oc_l1_wr.sv
oc_l1_excl.sv
oc_l1.sv
