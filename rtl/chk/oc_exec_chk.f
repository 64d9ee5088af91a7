oc_exec_alu_chk.sv
oc_exec_bind.sv
