# Layout of the reduced build on ASAP7

PNR_DIR = $(BUILD)/pnr
PNR_BUILD = reduced
PNR_CORES ?= 4
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=syn/config.mk \
           WORK_HOME=$(PNR_DIR)/flow MSF_RTL_DIR=$(PNR_DIR)/rtl MSF_BUILD=$(PNR_BUILD) \
           NUM_CORES=$(PNR_CORES)
PNR_RESULTS = $(PNR_DIR)/flow/results/asap7/msf_$(PNR_BUILD)/base

.PHONY: pnr pnr-flow pnr-check

pnr: pnr-flow pnr-check

# Place and route the reduced build
pnr-flow:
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
	@echo "pnr: running the flow on $(PNR_BUILD) with $(PNR_CORES) cores, log in $(PNR_DIR)/flow.log"
	@start=$$(date +%s); \
	$(PNR_FLOW) >$(PNR_DIR)/flow.log 2>&1 || { \
	  tail -30 $(PNR_DIR)/flow.log; echo "pnr: FAIL flow"; exit 1; }; \
	echo "pnr: flow finished in $$(( $$(date +%s) - start )) s" | tee $(PNR_DIR)/flow_time.txt
	@echo "pnr: timing both corners"
	@$(PNR_FLOW) run RUN_SCRIPT=syn/pnr_report.tcl MSF_REPORT=$(PNR_DIR)/report.txt \
	  >$(PNR_DIR)/report.log 2>&1 || { tail -30 $(PNR_DIR)/report.log; echo "pnr: FAIL timing report"; exit 1; }

# Check the reports of the last layout
pnr-check:
	$(PYTHON) scripts/pnr_check.py --work $(PNR_DIR)/flow --design msf_$(PNR_BUILD) --report $(PNR_DIR)/report.txt

# Gate-level reset check of the routed netlist in Icarus
GL_NETLIST ?= $(PNR_RESULTS)/6_final.v
GL_CELL_DIR = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GL_CELLS = $(wildcard $(GL_CELL_DIR)/*RVT*.v) $(GL_CELL_DIR)/empty.v
IVERILOG ?= iverilog
VVP ?= vvp

.PHONY: gl-reset

gl-reset:
	@test -f "$(GL_NETLIST)" || { echo "gl-reset: FAIL netlist $(GL_NETLIST) not found, run make pnr first"; exit 1; }
	@mkdir -p $(PNR_DIR)/gl
	@echo "gl-reset: compiling $(GL_NETLIST) with the ASAP7 cell models"
	@$(IVERILOG) -g2005 -s tb_reset -o $(PNR_DIR)/gl/reset.vvp syn/gl/tb_reset.v $(GL_NETLIST) $(GL_CELLS) \
	  >$(PNR_DIR)/gl/reset_build.log 2>&1 || { grep -v 'sorry: ifnone\|Timing checks are not supported' \
	  $(PNR_DIR)/gl/reset_build.log | tail -20; echo "gl-reset: FAIL compile"; exit 1; }
	@echo "gl-reset: running from unknown state"
	@$(VVP) -n $(PNR_DIR)/gl/reset.vvp | tee $(PNR_DIR)/gl/reset.log
	@grep -q '^PASS' $(PNR_DIR)/gl/reset.log || { echo "gl-reset: FAIL"; exit 1; }
	@echo "gl-reset: PASS"
