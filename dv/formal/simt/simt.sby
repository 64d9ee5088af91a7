# The SIMT stack keeps child masks disjoint with their union equal to the
# parent, stores the kept entries of a split under the growth rules, and
# returns them on a pop: two warps with one spill group of region each, local
# memory modelled in the harness with free backpressure, latency, bus errors
# and kills. Bounded model check to depth 14, enough for one warp to fill its
# on-chip entries and spill a group. A fill and the pop that returns a filled
# entry take about 36 steps, past this depth; the checker's concurrent form
# covers that path in simulation.
[options]
mode bmc
depth 14

[engines]
smtbmc bitwuzla

[script]
read_slang --top oc_simt_stack_fv oc_pkg.sv oc_issue_pkg.sv oc_rr_arb.sv fakeregfile_64x64.sv fakeregfile_128x64.sv oc_ram_1r1w.sv oc_simt_spill.sv oc_simt_stack.sv oc_simt_stack_fv.sv
prep -top oc_simt_stack_fv

[files]
../../../rtl/pkg/oc_pkg.sv
../../../rtl/issue/oc_issue_pkg.sv
../../../rtl/common/oc_rr_arb.sv
../../../rtl/macros/fakeregfile_64x64.sv
../../../rtl/macros/fakeregfile_128x64.sv
../../../rtl/common/oc_ram_1r1w.sv
../../../rtl/issue/oc_simt_spill.sv
../../../rtl/issue/oc_simt_stack.sv
oc_simt_stack_fv.sv
