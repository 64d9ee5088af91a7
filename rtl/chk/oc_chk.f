oc_fifo_chk.sv
oc_rr_arb_chk.sv
oc_common_bind.sv
-F oc_launch_chk.f
-F oc_fetch_chk.f
-F oc_issue_chk.f
-F oc_collect_chk.f
-F oc_exec_chk.f
-F oc_lsu_chk.f
-F oc_l1_chk.f
