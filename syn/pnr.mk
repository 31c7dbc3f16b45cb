# Layout of the reduced build on ASAP7

PNR_DIR = $(BUILD)/pnr
PNR_BUILD = reduced
PNR_CORES ?= 4
# The flow's practical size on this PDK
PNR_CELL_LIMIT ?= 40000
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/config.mk \
           WORK_HOME=$(PNR_DIR)/flow MSF_RTL_DIR=$(PNR_DIR)/rtl MSF_BUILD=$(PNR_BUILD) \
           NUM_CORES=$(PNR_CORES)
PNR_RESULTS = $(PNR_DIR)/flow/results/asap7/msf_$(PNR_BUILD)/base

PNR_SIGNOFF = $(PYTHON) scripts/pnr_check.py signoff --work $(PNR_DIR)/flow --design msf_$(PNR_BUILD) \
              --report $(PNR_DIR)/report.txt

.PHONY: pnr pnr-synth pnr-synth-report pnr-check

# Synthesize the reduced build through the flow
pnr-synth:
	@echo "pnr: checking tools"
	@test -n "$(FLOW_HOME)" && test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FAIL FLOW_HOME is not the OpenROAD flow"; exit 1; }
	@for tool in yosys openroad klayout; do \
	  command -v $$tool >/dev/null || { echo "pnr: FAIL $$tool not found"; exit 1; }; \
	done
	@echo "pnr: taking a snapshot of rtl"
	rm -rf $(PNR_DIR)
	mkdir -p $(PNR_DIR)
	cp -r rtl $(PNR_DIR)/rtl
	cp syn/msf_$(PNR_BUILD).f $(PNR_DIR)/rtl/
	@echo "pnr: synthesizing $(PNR_BUILD) with $(PNR_CORES) cores, log in $(PNR_DIR)/flow.log"
	@date +%s >$(PNR_DIR)/start_time.txt
	@$(PNR_FLOW) synth >$(PNR_DIR)/flow.log 2>&1 || { \
	  tail -30 $(PNR_DIR)/flow.log; echo "pnr: FAIL synthesis"; exit 1; }
	@echo "pnr: synthesized in $$(( $$(date +%s) - $$(cat $(PNR_DIR)/start_time.txt) )) s"

# Time the synthesized reduced build at WC before placement
pnr-synth-report:
	@echo "pnr: timing the synthesized netlist"
	@MSF_REPORT=$(PNR_DIR)/synth_report.txt $(PNR_FLOW) run RUN_SCRIPT=syn/report.tcl \
	  >$(PNR_DIR)/synth_timing.log 2>&1 || { tail -30 $(PNR_DIR)/synth_timing.log; echo "pnr: FAIL synthesis timing"; exit 1; }
	@sed -n '/^Setup at/,/endpoints failing/p' $(PNR_DIR)/synth_report.txt
	@echo "pnr: report in $(PNR_DIR)/synth_report.txt"

# Place, route and sign off the reduced build
pnr: pnr-synth
	$(PYTHON) scripts/pnr_check.py size --work $(PNR_DIR)/flow --design msf_$(PNR_BUILD) --limit $(PNR_CELL_LIMIT)
	@echo "pnr: placing and routing"
	@$(PNR_FLOW) >>$(PNR_DIR)/flow.log 2>&1 || { \
	  tail -30 $(PNR_DIR)/flow.log; echo "pnr: FAIL flow"; exit 1; }
	@echo "pnr: flow finished in $$(( $$(date +%s) - $$(cat $(PNR_DIR)/start_time.txt) )) s"
	@echo "pnr: timing both corners"
	@MSF_REPORT=$(PNR_DIR)/report.txt $(PNR_FLOW) run RUN_SCRIPT=syn/pnr_report.tcl \
	  >$(PNR_DIR)/report.log 2>&1 || { tail -30 $(PNR_DIR)/report.log; echo "pnr: FAIL timing report"; exit 1; }
	$(PNR_SIGNOFF)

# Check the reports of the last layout again
pnr-check:
	$(PNR_SIGNOFF)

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
