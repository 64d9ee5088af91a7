# ============================================================================
# formal_l1.mk : MSHR and serve queue response proof
# ============================================================================

FORMAL += formal-l1

.PHONY: formal-l1
formal-l1:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/mshr && sby -f -d $(abspath $(BUILD))/formal/l1_mshr_prove mshr.sby prove
	cd dv/formal/mshr && sby -f -d $(abspath $(BUILD))/formal/l1_mshr_reach mshr.sby reach
