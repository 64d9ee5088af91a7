oc_opcoll_arb_chk.sv
oc_opcoll_chk.sv
oc_opcoll_credit_chk.sv
oc_writeback_chk.sv
oc_rf_bank_chk.sv
oc_collect_bind.sv
