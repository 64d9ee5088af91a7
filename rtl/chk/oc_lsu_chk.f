oc_lsu_chk.sv
oc_lsu_kill_chk.sv
oc_lsu_kept_chk.sv
oc_lsu_return_chk.sv
oc_lsu_ldt_chk.sv
oc_lsu_wrtrack_chk.sv
oc_lsu_bind.sv
oc_lsu_kept_bind.sv
oc_lsu_return_bind.sv
oc_lsu_ldt_bind.sv
oc_lsu_wrtrack_bind.sv
