# SIMT stack masks, spill and fill at 4 on-chip entries, groups of 2 entries,
# a region of one group per warp and 2-bit PCs.
# deep:       one warp, 3 lanes, bounded model check to depth 21, which holds
#             a spill, its fill and the pop of the filled entry.
# reach:      cover run of the deep size, depth 21: a spill, a fill, the pop of
#             the filled entry (step 20) and a fill with a bus error.
# pair:       two warps sharing the spill engine and the fill buffer, 4 lanes,
#             bounded model check to depth 14.
# pair_reach: cover run of the pair size, depth 14: a spill and an overflow.
[tasks]
deep
reach
pair
pair_reach

[options]
deep: mode bmc
deep: depth 21
reach: mode cover
reach: depth 21
pair: mode bmc
pair: depth 14
pair_reach: mode cover
pair_reach: depth 14

[engines]
deep: abc bmc3
pair: abc bmc3
reach: smtbmc yices
pair_reach: smtbmc yices

[script]
deep: read_slang -G USED=1 -G LANES=3 --top oc_simt_stack_fv oc_pkg.sv oc_issue_pkg.sv oc_rr_arb.sv fakeregfile_64x64.sv oc_ram_1r1w.sv oc_simt_spill.sv oc_simt_stack.sv oc_simt_stack_fv.sv
reach: read_slang -G USED=1 -G LANES=3 --top oc_simt_stack_fv oc_pkg.sv oc_issue_pkg.sv oc_rr_arb.sv fakeregfile_64x64.sv oc_ram_1r1w.sv oc_simt_spill.sv oc_simt_stack.sv oc_simt_stack_fv.sv
pair: read_slang -G USED=2 -G LANES=4 --top oc_simt_stack_fv oc_pkg.sv oc_issue_pkg.sv oc_rr_arb.sv fakeregfile_64x64.sv oc_ram_1r1w.sv oc_simt_spill.sv oc_simt_stack.sv oc_simt_stack_fv.sv
pair_reach: read_slang -G USED=2 -G LANES=4 --top oc_simt_stack_fv oc_pkg.sv oc_issue_pkg.sv oc_rr_arb.sv fakeregfile_64x64.sv oc_ram_1r1w.sv oc_simt_spill.sv oc_simt_stack.sv oc_simt_stack_fv.sv
prep -top oc_simt_stack_fv

[files]
../../../rtl/pkg/oc_pkg.sv
../../../rtl/issue/oc_issue_pkg.sv
../../../rtl/common/oc_rr_arb.sv
fakeregfile_64x64.sv
../../../rtl/common/oc_ram_1r1w.sv
../../../rtl/issue/oc_simt_spill.sv
../../../rtl/issue/oc_simt_stack.sv
oc_simt_stack_fv.sv
