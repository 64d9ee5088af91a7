# Operand delivery of the collector read arbitration.
# small: 3 units x 2 operand slots x 2 banks, proved by PDR, BMC to depth 24.
# mid:   4 units x 3 operand slots x 4 banks, proved by PDR.
# reach: the small size reaches the bound (cover, depth 12).
[tasks]
prove
bmc
mid
reach

[options]
prove: mode prove
mid: mode prove
bmc: mode bmc
bmc: depth 24
reach: mode cover
reach: depth 12

[engines]
prove: abc pdr
mid: abc pdr
bmc: smtbmc boolector
reach: smtbmc boolector

[script]
prove: read_slang --top oc_opcoll_fv oc_rr_arb.sv oc_bank_arb.sv oc_opcoll_fv.sv
bmc: read_slang --top oc_opcoll_fv oc_rr_arb.sv oc_bank_arb.sv oc_opcoll_fv.sv
reach: read_slang --top oc_opcoll_fv oc_rr_arb.sv oc_bank_arb.sv oc_opcoll_fv.sv
mid: read_slang --top oc_opcoll_fv -G UNITS=4 -G SLOTS=3 -G BANKS=4 -G BANK_W=2 oc_rr_arb.sv oc_bank_arb.sv oc_opcoll_fv.sv
prep -top oc_opcoll_fv

[files]
../../../rtl/common/oc_rr_arb.sv
../../../rtl/collect/oc_bank_arb.sv
oc_opcoll_fv.sv
