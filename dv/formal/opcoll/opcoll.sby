# Operand delivery of the collector read arbitration: 3 units x 2 operand
# slots x 2 banks. Unbounded proof by PDR; the BMC task checks depth 24.
[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 24

[engines]
prove: abc pdr
bmc: smtbmc boolector

[script]
read_slang --top oc_opcoll_fv oc_rr_arb.sv oc_bank_arb.sv oc_opcoll_fv.sv
prep -top oc_opcoll_fv

[files]
../../../rtl/common/oc_rr_arb.sv
../../../rtl/collect/oc_bank_arb.sv
oc_opcoll_fv.sv
