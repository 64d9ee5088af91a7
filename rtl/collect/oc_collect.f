oc_opcoll.sv
oc_writeback.sv
