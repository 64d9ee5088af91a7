-F chk/oc_chk.f
