oc_launch_chk.sv
oc_launch_bind.sv
oc_launch_barrier_chk.sv
oc_launch_barrier_bind.sv
