# ============================================================================
# equiv_M06.eqy : fetch hold count counting up against the original
# ============================================================================
# The hold counts differ in value (1 against 3) in the cycle between load
# and zero, so they are left unmatched. The partition that holds each
# warp's count and its eligibility is proved by k-induction, the rest by SAT.

[gold]
read_slang --top oc_fetch @ROOT@/rtl/pkg/oc_pkg.sv @ROOT@/rtl/fetch/oc_icache_pkg.sv @ROOT@/rtl/fetch/oc_fetch_pkg.sv @ROOT@/rtl/common/oc_rr_arb.sv @ROOT@/rtl/fetch/oc_fetch.sv
prep -top oc_fetch

[gate]
read_slang --top oc_fetch @ROOT@/rtl/pkg/oc_pkg.sv @ROOT@/rtl/fetch/oc_icache_pkg.sv @ROOT@/rtl/fetch/oc_fetch_pkg.sv @ROOT@/rtl/common/oc_rr_arb.sv @MUTANT@
prep -top oc_fetch

[match *]
gold-nomatch warp_hold_q*
gate-nomatch warp_hold_q*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 5
engine smtbmc yices
pin oc_fetch.sel_eligible.0
pin oc_fetch.sel_eligible.1
pin oc_fetch.sel_eligible.2
pin oc_fetch.sel_eligible.3
pin oc_fetch.sel_eligible.4
pin oc_fetch.sel_eligible.5
pin oc_fetch.sel_eligible.6
pin oc_fetch.sel_eligible.7
pin oc_fetch.sel_eligible.8
pin oc_fetch.sel_eligible.9
pin oc_fetch.sel_eligible.10
pin oc_fetch.sel_eligible.11
pin oc_fetch.sel_eligible.12
pin oc_fetch.sel_eligible.13
pin oc_fetch.sel_eligible.14
pin oc_fetch.sel_eligible.15
