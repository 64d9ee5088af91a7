oc_macros_bb.sv
