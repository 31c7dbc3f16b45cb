# Port-only top-level test of the reduced build, on the RTL and on the synthesized netlist

GL_TEST_DIR = $(BUILD)/gl_test
GL_TEST_BUILD_F ?= syn/msf_reduced.f
GL_TEST_MODEL ?= reduced
GL_TEST_NETLIST ?= $(BUILD)/pnr/flow/results/asap7/msf_reduced/base/1_2_yosys.v
GL_TEST_SEED ?= 1
GL_TEST_CROSSINGS ?= 1000
GL_TEST_PARAMS = $(shell sed -n 's/^-G/-G/p' $(GL_TEST_BUILD_F))
GL_TEST_LIBERTY = $(filter-out %FAKE.lib,$(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_*_RVT_TT_nldm_*.lib*))
GL_TEST_SOURCES = dv/tb/tb_gl.sv dv/tb/msf_tb_bench.svh dv/tb/gl_files.f dv/tb/msf_tb_pkg.sv dv/tb/msf_ecc_pkg.sv dv/tb/msf_frontend.sv \
                  dv/tb/msf_receiver.sv dv/tb/msf_fcmd_source.sv dv/tb/msf_i2c_controller.sv

# The C++ of the flat netlist is about 100 MB. It is compiled file by file,
# because Verilator would otherwise join it into one file per build job, which
# takes the compiler hours at -O1.
GL_TEST_VERILATOR = $(VERILATOR) --binary --timing -Wno-fatal -Wno-lint -Wno-style --x-assign unique \
                    --x-initial unique -O2 -MAKEFLAGS "OPT_FAST=-O1 OPT_GLOBAL=-O1 OPT_SLOW=-O0" \
                    --build-jobs $(JOBS) --output-groups 0 --top-module tb_gl -o Vtb_gl

.PHONY: gl-test gl-test-rtl

# Simulate one build of the testbench and compare its log with the model: folder, label
define GL_TEST_RUN
	@dir=$(1); \
	echo "$(2): run seed $(GL_TEST_SEED), $(GL_TEST_CROSSINGS) crossings after the apply"; \
	: >$$dir/config.txt; \
	start=$$(date +%s); \
	status=0; $$dir/Vtb_gl +log=$$dir/run.log +seed=$(GL_TEST_SEED) +crossings=$(GL_TEST_CROSSINGS) \
	  +verilator+rand+reset+2 +verilator+seed+$(GL_TEST_SEED) >$$dir/sim.log 2>&1 || status=$$?; \
	echo "$(2): simulated in $$(( $$(date +%s) - start )) s"; \
	grep -E '^tb: [0-9]+ (crossings|data frames|calibration)' $$dir/sim.log || true; \
	result=PASS; \
	if [ $$status -ne 0 ] || ! grep -q '^PASS' $$dir/sim.log; then \
	  grep -m 10 -E '^(ERROR|FAIL)|%Error' $$dir/sim.log; echo "$(2): FAIL simulation"; result=FAIL; \
	fi; \
	echo "$(2): checking the log against the model"; \
	status=0; $(PYTHON) dv/model/msf_check.py --build $(GL_TEST_MODEL) --config $$dir/config.txt \
	  --log $$dir/run.log --report $$dir/report.txt >$$dir/check.log 2>&1 || status=$$?; \
	grep -E '^check: [0-9]+ frames compared' $$dir/check.log || true; \
	if [ $$status -ne 0 ] || ! tail -1 $$dir/check.log | grep -q '^PASS'; then \
	  grep -m 10 -E 'error|FAIL' $$dir/check.log; echo "$(2): FAIL check"; result=FAIL; \
	fi; \
	echo "$(2): $$result"; [ $$result = PASS ]
endef

# The RTL of the reduced build through the same testbench
$(GL_TEST_DIR)/rtl/Vtb_gl: $(GL_TEST_SOURCES) $(GL_TEST_BUILD_F) $(wildcard rtl/*.v) $(wildcard rtl/*.vh)
	@mkdir -p $(dir $@)
	@echo "gl-test-rtl: building the testbench on the RTL of $(GL_TEST_BUILD_F)"
	@$(GL_TEST_VERILATOR) -Irtl -f $(GL_TEST_BUILD_F) -f dv/tb/gl_files.f -Mdir $(dir $@) \
	  >$(dir $@)build.log 2>&1 || { tail -20 $(dir $@)build.log; echo "gl-test-rtl: FAIL build"; exit 1; }

gl-test-rtl: $(GL_TEST_DIR)/rtl/Vtb_gl
	$(call GL_TEST_RUN,$(GL_TEST_DIR)/rtl,gl-test-rtl)

# The synthesized netlist, each cell taken as logic from its Liberty function
$(GL_TEST_DIR)/gates/gates.v: $(GL_TEST_NETLIST) syn/gl/gates.tcl
	@test -n "$(GL_TEST_LIBERTY)" || { echo "gl-test: FAIL no ASAP7 Liberty files under FLOW_HOME"; exit 1; }
	@mkdir -p $(dir $@)
	@echo "gl-test: reading $(GL_TEST_NETLIST) with the ASAP7 Liberty functions"
	@$(YOSYS) -q -l $(dir $@)gates.log -c syn/gl/gates.tcl -- $(GL_TEST_NETLIST) $@ $(GL_TEST_LIBERTY) \
	  >/dev/null 2>&1 || { grep -E 'ERROR|Assert|Warning' $(dir $@)gates.log | tail -10; \
	  echo "gl-test: FAIL netlist conversion"; exit 1; }
	@grep -E '^ +[0-9]+ +(cells|\$$_DFF_P_)$$' $(dir $@)gates.log | sed 's/^ */gl-test: flat netlist, /'

$(GL_TEST_NETLIST):
	@echo "gl-test: FAIL netlist $@ not found, run make pnr-synth first"; exit 1

$(GL_TEST_DIR)/gates/Vtb_gl: $(GL_TEST_DIR)/gates/gates.v $(GL_TEST_SOURCES)
	@echo "gl-test: building the testbench on the netlist"
	@start=$$(date +%s); \
	$(GL_TEST_VERILATOR) -DMSF_GATES $(GL_TEST_PARAMS) $(GL_TEST_DIR)/gates/gates.v -f dv/tb/gl_files.f \
	  -Mdir $(dir $@) >$(dir $@)build.log 2>&1 || { tail -20 $(dir $@)build.log; echo "gl-test: FAIL build"; exit 1; }; \
	echo "gl-test: built in $$(( $$(date +%s) - start )) s"

gl-test: $(GL_TEST_DIR)/gates/Vtb_gl
	$(call GL_TEST_RUN,$(GL_TEST_DIR)/gates,gl-test)
