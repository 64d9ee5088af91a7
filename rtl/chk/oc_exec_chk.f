oc_exec_alu_chk.sv
oc_exec_hs_chk.sv
oc_result_queue_chk.sv
oc_exec_bind.sv
