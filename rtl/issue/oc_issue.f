oc_issue_pkg.sv
oc_decode.sv
oc_ibuffer.sv
oc_scoreboard.sv
oc_pred_file.sv
oc_simt_spill.sv
oc_simt_stack.sv
oc_warp_sched.sv
oc_issue.sv
