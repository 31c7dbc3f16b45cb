# Layout of the units at the reduced sizes on ASAP7

PNR_DIR = $(BUILD)/pnr
PNR_BUILD = reduced
PNR_CORES ?= 4

# Units of msf_top, largest first
PNR_UNITS = config voter fitter hitbuf intake_port collector counters framer timer merge \
            i2c_target counter_events fcmd watchdog
PNR_UNIT ?=

# The flow's practical size on this PDK
PNR_CELL_LIMIT ?= 40000

# The configuration unit and the voter stay above the limit at the smallest
# sizes that the RTL elaborates, because the coefficient table and the
# accumulator words are held in flops. They are laid out at that size, so
# their size check warns instead of stopping.
PNR_OVERSIZE_UNITS = config voter

# Without PNR_UNIT, pnr-synth and pnr-synth-report take the whole msf_top
# (for make gl-reset) in build/pnr, and pnr and pnr-check take every unit.
PNR_WORK = $(if $(PNR_UNIT),$(PNR_DIR)/$(PNR_UNIT),$(PNR_DIR))
PNR_DESIGN = $(if $(PNR_UNIT),msf_$(PNR_UNIT)_$(PNR_BUILD),msf_$(PNR_BUILD))
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/config.mk \
           WORK_HOME=$(PNR_WORK)/flow MSF_RTL_DIR=$(PNR_WORK)/rtl MSF_BUILD=$(PNR_BUILD) \
           MSF_UNIT=$(or $(PNR_UNIT),top) NUM_CORES=$(PNR_CORES)
PNR_RESULTS = $(PNR_DIR)/flow/results/asap7/msf_$(PNR_BUILD)/base
PNR_TAG = pnr$(if $(PNR_UNIT), $(PNR_UNIT)):

PNR_SIZE = $(PYTHON) scripts/pnr_check.py size --work $(PNR_WORK)/flow --design $(PNR_DESIGN) \
           --limit $(PNR_CELL_LIMIT) $(if $(filter $(PNR_UNIT),$(PNR_OVERSIZE_UNITS)),--warn)
PNR_PERIOD := $(shell sed -n 's/^set clk_period \([0-9]*\)$$/\1/p' syn/constraints.sdc)
PNR_SIGNOFF = $(PYTHON) scripts/pnr_check.py signoff --work $(PNR_WORK)/flow --design $(PNR_DESIGN) \
              --report $(PNR_WORK)/report.txt --unit $(PNR_UNIT) --summary $(PNR_DIR)/summary.txt \
              --period $(PNR_PERIOD)

ifneq ($(PNR_UNIT),)
ifeq ($(filter $(PNR_UNIT),$(PNR_UNITS)),)
$(error PNR_UNIT=$(PNR_UNIT) is not one of $(PNR_UNITS))
endif
endif

.PHONY: pnr pnr-synth pnr-synth-report pnr-check

# Synthesize one unit, or the whole reduced build, through the flow
pnr-synth:
	@echo "$(PNR_TAG) removing the last layout"
	rm -rf $(PNR_WORK)/flow $(PNR_WORK)/rtl
	rm -f $(addprefix $(PNR_WORK)/,flow.log start_time.txt synth_report.txt synth_timing.log report.txt report.log)
	@echo "$(PNR_TAG) checking tools"
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || { echo "$(PNR_TAG) FAIL FLOW_HOME is not the OpenROAD flow"; exit 1; }
	@for tool in yosys openroad klayout; do \
	  command -v $$tool >/dev/null || { echo "$(PNR_TAG) FAIL $$tool not found"; exit 1; }; \
	done
	@echo "$(PNR_TAG) taking a snapshot of rtl"
	mkdir -p $(PNR_WORK)
	cp -r rtl $(PNR_WORK)/rtl
	cp syn/msf_$(PNR_BUILD).f $(PNR_WORK)/rtl/
	@echo "$(PNR_TAG) synthesizing $(PNR_DESIGN) with $(PNR_CORES) cores, log in $(PNR_WORK)/flow.log"
	@date +%s >$(PNR_WORK)/start_time.txt
	@$(PNR_FLOW) synth >$(PNR_WORK)/flow.log 2>&1 || { \
	  tail -30 $(PNR_WORK)/flow.log; echo "$(PNR_TAG) FAIL synthesis"; exit 1; }
	@echo "$(PNR_TAG) synthesized in $$(( $$(date +%s) - $$(cat $(PNR_WORK)/start_time.txt) )) s"

# Time the synthesized netlist at WC before placement
pnr-synth-report:
	@echo "$(PNR_TAG) timing the synthesized netlist"
	@MSF_REPORT=$(PNR_WORK)/synth_report.txt $(PNR_FLOW) run RUN_SCRIPT=syn/report.tcl \
	  >$(PNR_WORK)/synth_timing.log 2>&1 || { tail -30 $(PNR_WORK)/synth_timing.log; echo "$(PNR_TAG) FAIL synthesis timing"; exit 1; }
	@sed -n '/^Setup at/,/endpoints failing/p' $(PNR_WORK)/synth_report.txt
	@echo "$(PNR_TAG) report in $(PNR_WORK)/synth_report.txt"

ifeq ($(PNR_UNIT),)

# Lay out every unit in turn and fail at the end if any failed. A unit that
# stops before its reports still gets a failing row in the summary.
pnr:
	@rm -f $(PNR_DIR)/summary.txt; \
	failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr PNR_UNIT=$$unit || { \
	    failed="$$failed $$unit"; \
	    $(MAKE) --no-print-directory pnr-check PNR_UNIT=$$unit >/dev/null 2>&1 || true; \
	  }; \
	done; \
	echo "pnr: summary in $(PNR_DIR)/summary.txt"; \
	cat $(PNR_DIR)/summary.txt; \
	if [ -n "$$failed" ]; then echo "pnr: FAIL$$failed"; exit 1; fi; \
	echo "pnr: PASS"

# Check the reports of every unit again
pnr-check:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
	  $(MAKE) --no-print-directory pnr-check PNR_UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	cat $(PNR_DIR)/summary.txt; \
	if [ -n "$$failed" ]; then echo "pnr-check: FAIL$$failed"; exit 1; fi; \
	echo "pnr-check: PASS"

else

# Place, route and sign off one unit. A failed step still writes the unit's
# row of the summary.
pnr: pnr-synth
	$(PNR_SIZE) || { $(PNR_SIGNOFF) || true; exit 1; }
	@echo "$(PNR_TAG) placing and routing"
	@$(PNR_FLOW) >>$(PNR_WORK)/flow.log 2>&1 || { \
	  tail -30 $(PNR_WORK)/flow.log; echo "$(PNR_TAG) FAIL flow"; $(PNR_SIGNOFF) || true; exit 1; }
	@echo "$(PNR_TAG) flow finished in $$(( $$(date +%s) - $$(cat $(PNR_WORK)/start_time.txt) )) s"
	@echo "$(PNR_TAG) timing both corners"
	@MSF_REPORT=$(PNR_WORK)/report.txt $(PNR_FLOW) run RUN_SCRIPT=syn/pnr_report.tcl \
	  >$(PNR_WORK)/report.log 2>&1 || { \
	  tail -30 $(PNR_WORK)/report.log; echo "$(PNR_TAG) FAIL timing report"; $(PNR_SIGNOFF) || true; exit 1; }
	$(PNR_SIGNOFF)

# Check the reports of the last layout of one unit again
pnr-check:
	$(PNR_SIGNOFF)

endif

# Gate-level reset check of the synthesized netlist in Icarus
GL_NETLIST ?= $(PNR_RESULTS)/1_2_yosys.v
GL_DIR = $(BUILD)/gl
GL_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS = $(wildcard $(GL_CELL_DIR)/*RVT*.v) $(GL_CELL_DIR)/empty.v
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gl-reset

gl-reset:
	@test -f "$(GL_NETLIST)" || { echo "gl-reset: FAIL netlist $(GL_NETLIST) not found, run make pnr-synth first"; exit 1; }
	@mkdir -p $(GL_DIR)
	@echo "gl-reset: compiling $(GL_NETLIST) with the ASAP7 cell models"
	@$(IVERILOG) -g2005 -s tb_reset -o $(GL_DIR)/reset.vvp syn/gl/tb_reset.v $(GL_NETLIST) $(GL_CELLS) \
	  >$(GL_DIR)/reset_build.log 2>&1 || { grep -v 'sorry: ifnone\|Timing checks are not supported' \
	  $(GL_DIR)/reset_build.log | tail -20; echo "gl-reset: FAIL compile"; exit 1; }
	@echo "gl-reset: running from unknown state"
	@$(VVP) -n $(GL_DIR)/reset.vvp | tee $(GL_DIR)/reset.log
	@grep -q '^PASS' $(GL_DIR)/reset.log || { echo "gl-reset: FAIL"; exit 1; }
	@echo "gl-reset: PASS"
