# ============================================================================
# formal_collect.mk : operand delivery proof of the collector
# ============================================================================

FORMAL += formal-collect

.PHONY: formal-collect
formal-collect:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/opcoll && sby -f -d $(abspath $(BUILD))/formal/opcoll_prove opcoll.sby prove
	cd dv/formal/opcoll && sby -f -d $(abspath $(BUILD))/formal/opcoll_mid opcoll.sby mid
	cd dv/formal/opcoll && sby -f -d $(abspath $(BUILD))/formal/opcoll_bmc opcoll.sby bmc
	cd dv/formal/opcoll && sby -f -d $(abspath $(BUILD))/formal/opcoll_reach opcoll.sby reach
