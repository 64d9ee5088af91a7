# ============================================================================
# formal_issue.mk : scoreboard hazard and SIMT stack mask proofs
# ============================================================================

FORMAL += formal-issue

.PHONY: formal-issue formal-issue-scoreboard formal-issue-simt
formal-issue: formal-issue-scoreboard formal-issue-simt

formal-issue-scoreboard:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/scoreboard && sby -f -d $(abspath $(BUILD))/formal/issue_scoreboard scoreboard.sby

formal-issue-simt:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/simt && sby -f -d $(abspath $(BUILD))/formal/issue_simt simt.sby
