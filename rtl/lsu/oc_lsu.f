oc_lsu_pkg.sv
oc_lsu_arb.sv
oc_lsu_cfg.sv
oc_lsu_check.sv
oc_lsu_agu.sv
oc_lsu_coalesce_ctrl.sv
oc_lsu_coalesce_slice.sv
oc_lsu_coalesce.sv
oc_lsu_l1req.sv
oc_lsu_drop.sv
oc_lsu_kept.sv
oc_lsu_ldtable_ctrl.sv
oc_lsu_ldtable_slice.sv
oc_lsu_ldtable.sv
oc_lsu_return_ctrl.sv
oc_lsu_return_slice.sv
oc_lsu_return.sv
oc_lsu_wrtrack.sv
oc_lsu_atom_ctrl.sv
oc_lsu_atom_slice.sv
oc_lsu_atom.sv
oc_lsu_event.sv
oc_lsu_kill.sv
oc_lsu_gate.sv
oc_lsu_retire.sv
oc_lsu_ldtport.sv
oc_lsu_fault.sv
oc_lsu_l1req_ctrl.sv
oc_lsu_l1req_slice.sv
oc_lsu.sv
