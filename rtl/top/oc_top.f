oc_subcore.sv
oc_sm.sv
