oc_launch_chk.sv
oc_launch_bind.sv
