oc_pkg.sv
