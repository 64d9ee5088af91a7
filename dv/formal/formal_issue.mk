# ============================================================================
# formal_issue.mk : scoreboard hazard and SIMT stack mask proofs
# ============================================================================

FORMAL += formal-issue

SIMT_SBY := cd dv/formal/simt && sby -f -d $(abspath $(BUILD))/formal/issue_simt

.PHONY: formal-issue formal-issue-scoreboard formal-issue-simt formal-issue-simt-deep \
        formal-issue-simt-pair formal-issue-simt-reach formal-issue-simt-pair_reach
formal-issue: formal-issue-scoreboard formal-issue-simt

formal-issue-scoreboard:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/scoreboard && sby -f -d $(abspath $(BUILD))/formal/issue_scoreboard scoreboard.sby

# The four SIMT stack tasks run two at a time.
formal-issue-simt:
	$(MAKE) --no-print-directory -j2 formal-issue-simt-deep formal-issue-simt-pair \
	  formal-issue-simt-pair_reach formal-issue-simt-reach

formal-issue-simt-deep formal-issue-simt-pair formal-issue-simt-reach formal-issue-simt-pair_reach:
	@mkdir -p $(BUILD)/formal
	$(SIMT_SBY)_$(subst formal-issue-simt-,,$@) simt.sby $(subst formal-issue-simt-,,$@)
