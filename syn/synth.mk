# Synthesis and timing on ASAP7

BUILD ?= build
JOBS ?= $(shell nproc)
SYNTH_DIR = $(BUILD)/synth
SYNTH_CORES ?= $(JOBS)

# Run the stock flow on one build
SYNTH_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/config.mk \
             WORK_HOME=$(SYNTH_DIR)/$(1)/flow MSF_RTL_DIR=$(SYNTH_DIR)/$(1)/rtl MSF_BUILD=$(1) \
             NUM_CORES=$(SYNTH_CORES)

.PHONY: synth synth-large synth-small

synth: synth-large

# Synthesize and time one build
define SYNTH_RULES
synth-$(1):
	@echo "synth: $(1) checking tools"
	@test -n "$$(FLOW_HOME)" && test -f "$$(FLOW_HOME)/Makefile" || { echo "synth: FAIL FLOW_HOME is not the OpenROAD flow"; exit 1; }
	@for tool in yosys openroad; do \
	  command -v $$$$tool >/dev/null || { echo "synth: FAIL $$$$tool not found"; exit 1; }; \
	done
	@echo "synth: $(1) taking a snapshot of rtl"
	rm -rf $(SYNTH_DIR)/$(1) $(SYNTH_DIR)/$(2)
	mkdir -p $(SYNTH_DIR)/$(1)
	cp -r rtl $(SYNTH_DIR)/$(1)/rtl
	@echo "synth: $(1) running Yosys through the flow"
	@start=$$$$(date +%s); \
	$(call SYNTH_FLOW,$(1)) synth >$(SYNTH_DIR)/$(1)/synth.log 2>&1 || { \
	  tail -30 $(SYNTH_DIR)/$(1)/synth.log; echo "synth: FAIL $(1) synthesis"; exit 1; }; \
	echo "synth: $(1) synthesized in $$$$(( $$$$(date +%s) - start )) s"
	@echo "synth: $(1) timing with OpenROAD"
	@MSF_REPORT=$(SYNTH_DIR)/$(2) $(call SYNTH_FLOW,$(1)) run RUN_SCRIPT=syn/report.tcl \
	  >$(SYNTH_DIR)/$(1)/timing.log 2>&1 || { \
	  tail -30 $(SYNTH_DIR)/$(1)/timing.log; echo "synth: FAIL $(1) timing run"; exit 1; }
	@grep -q '^report: worst slack' $(SYNTH_DIR)/$(1)/timing.log || { \
	  tail -30 $(SYNTH_DIR)/$(1)/timing.log; echo "synth: FAIL $(1) timing run did not finish"; exit 1; }
	@for section in 'Cells per unit' 'Setup at WC' 'Voted registers' 'Constraint checks' 'Worst endpoints' 'Worst path per unit' 'Path details'; do \
	  grep -q "^$$$$section" $(SYNTH_DIR)/$(2) || { echo "synth: FAIL $(1) report lacks $$$$section"; exit 1; }; \
	done
	@echo "synth: $(1) report in $(SYNTH_DIR)/$(2)"
	@sed -n '/^Cells per unit/,/endpoints failing/p' $(SYNTH_DIR)/$(2)
	@sed -n '/^Voted registers/,/^$$$$/p' $(SYNTH_DIR)/$(2)
	@grep -q '^voted copies clean' $(SYNTH_DIR)/$(2) || { \
	  echo "synth: FAIL $(1) voted copies, see $(SYNTH_DIR)/$(2)"; exit 1; }
	@grep -q '^constraint checks clean' $(SYNTH_DIR)/$(2) || { \
	  echo "synth: FAIL $(1) constraint checks, see $(SYNTH_DIR)/$(2)"; exit 1; }
	@if grep -q '^worst slack -' $(SYNTH_DIR)/$(2); then \
	  echo "synth: FAIL $(1) setup slack is negative"; exit 1; \
	fi
	@echo "synth: PASS $(1)"
endef

$(eval $(call SYNTH_RULES,large,report.txt))
$(eval $(call SYNTH_RULES,small,report_small.txt))
