oc_l1_pkg.sv
oc_smem_array.sv
oc_l1_tags.sv
oc_l1_mshr.sv
oc_l1_serve.sv
oc_l1_fill.sv
oc_l1_wr.sv
oc_l1_excl.sv
oc_l1_lookup.sv
oc_l1_park.sv
oc_l1_probe.sv
oc_l1_bank.sv
oc_l1_rsp.sv
oc_l1_port.sv
oc_l1_ctl.sv
oc_l1_ar.sv
oc_l1_access.sv
oc_l1.sv
