-F chk/oc_chk.f
chk/oc_drain_chk.sv
chk/oc_drain_bind.sv
