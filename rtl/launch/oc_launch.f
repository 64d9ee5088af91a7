oc_launch.sv
