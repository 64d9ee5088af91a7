oc_fma.sv
oc_int_unit.sv
oc_fp_misc.sv
oc_alu_lane.sv
oc_alu_ctrl.sv
oc_alu.sv
oc_dp4a_lane.sv
oc_result_queue.sv
oc_sfu_table.sv
oc_sfu_lane.sv
oc_sfu_ctrl.sv
oc_sfu.sv
oc_variant_fp64_ctrl.sv
oc_variant_dp4a_ctrl.sv
oc_variant.sv
