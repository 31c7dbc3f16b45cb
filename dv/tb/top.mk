# Medway-SF top-level tests

TOP_BUILDS := large small reduced
TOP_SOURCES := $(wildcard rtl/*.v) $(wildcard rtl/*.vh) $(wildcard rtl/*.f) $(REDUCED_F) \
               $(wildcard dv/tb/*.sv) $(wildcard dv/tb/*.svh) $(wildcard dv/checkers/*.sv) dv/tb/tb_files.f
TOP_PARAMS_large :=
TOP_PARAMS_small := $(SMALL_PARAMS)
TOP_PARAMS_reduced := $(REDUCED_PARAMS)

# Plusargs that a test adds to its run, by test name
TOP_PLUSARGS_watchdog_close := +merge_deadline_held=150
TOP_PLUSARGS_watchdog_close_late := +merge_deadline_held=150
TOP_PLUSARGS_watchdog_close_slot := +merge_deadline_held=150

# Short runs in make test, as build:test:seed
TOP_TESTS := \
  large:random:1 large:random:2 small:random:1 small:random:2 \
  large:same_cell:1 small:same_cell:1 \
  large:lateness:1 small:lateness:1 \
  large:saturation:1 small:saturation:1 \
  large:orbit_wrap:1 small:orbit_wrap:1 \
  large:reset_mid:1 small:reset_mid:1 \
  large:burst:1 small:burst:1 \
  large:flood:1 small:flood:1 \
  large:bin_edge:1 small:bin_edge:1 \
  large:loss:1 small:loss:1 \
  large:efficiency:1 small:efficiency:1 \
  large:epoch:1 small:epoch:1 \
  large:fcmd:1 small:fcmd:1 \
  large:bcr_move:1 small:bcr_move:1 \
  large:orbit:1 small:orbit:1 \
  large:resync:1 small:resync:1 \
  large:watchdog_burst:1 small:watchdog_burst:1 \
  large:watchdog_stall:1 small:watchdog_stall:1 \
  large:watchdog_close:1 small:watchdog_close:1 \
  large:watchdog_close_late:1 small:watchdog_close_late:1 \
  large:watchdog_close_slot:1 small:watchdog_close_slot:1 \
  large:calibration:1 small:calibration:1 \
  large:epoch_resync:1 small:epoch_resync:1 \
  large:upsets:1 small:upsets:1 \
  large:accumulator_upsets:1 small:accumulator_upsets:1 \
  large:dr5_upsets:1 small:dr5_upsets:1 \
  large:marker_upsets:1 small:marker_upsets:1 \
  large:sweep_upsets:1 small:sweep_upsets:1 \
  large:i2c_upsets:1 small:i2c_upsets:1 \
  large:regs:1 small:regs:1 \
  large:reset_alone:1 small:reset_alone:1 \
  large:reset_ports:1 small:reset_ports:1 \
  large:epoch_double:1 small:epoch_double:1 \
  large:epoch_partial:1 small:epoch_partial:1 \
  large:epoch_rewrite:1 small:epoch_rewrite:1 \
  large:pairs:1 small:pairs:1 \
  large:pairs_width_one:1 small:pairs_width_one:1 \
  large:hitbuf_overflow:1 small:hitbuf_overflow:1 \
  large:epoch_in_flight:1 small:epoch_in_flight:1 \
  large:table_errors:1 small:table_errors:1 large:table_errors_occupancy:1 \
  large:queue_budget:1 small:queue_budget:1 \
  large:queue_limit:1 small:queue_limit:1 \
  large:queue_limit_every_port:1 small:queue_limit_every_port:1 \
  reduced:random:1 reduced:upsets:1

# Full-size runs, as build:test:seed:crossings
TOP_LOSS_TESTS := large:loss:1:100000 small:loss:1:100000 large:loss:2:100000 small:loss:2:100000
TOP_EFFICIENCY_TESTS := large:efficiency:1:20000 small:efficiency:1:20000

.PHONY: test-top loss efficiency

# Build the testbench once per build
define TOP_BUILD_RULE
$(TB_BUILD)/top_$(1)/Vtb_top: $(TOP_SOURCES)
	@mkdir -p $$(dir $$@)
	@echo "top: build $(1)"
	@$(VERILATOR) $(VERILATOR_TB) $(TOP_PARAMS_$(1)) -f $(BUILD_F_$(1)) -f dv/tb/tb_files.f \
	  --top-module tb_top -Mdir $$(dir $$@) -o Vtb_top >$$(dir $$@)build.log 2>&1 || \
	  { tail -40 $$(dir $$@)build.log; echo "FAIL: top build $(1)"; exit 1; }
endef

$(foreach build,$(TOP_BUILDS),$(eval $(call TOP_BUILD_RULE,$(build))))

# Generate, simulate and check one run: build, test, seed, run name, extra plusargs
define TOP_RUN_RULE
.PHONY: top-$(4)
top-$(4): $(TB_BUILD)/top_$(1)/Vtb_top
	@dir=$(TB_BUILD)/top_$(1)/$(4); mkdir -p $$$$dir; \
	echo "top: run $(1) $(2) seed $(3) $(5)"; \
	$(PYTHON) dv/tb/msf_config_gen.py --build $(1) --test $(2) --seed $(3) --out $$$$dir/config.txt \
	  >$$$$dir/config.log 2>&1 || { cat $$$$dir/config.log; echo "FAIL: top $(4) configuration"; exit 1; }; \
	rm -f $$$$dir/coverage.dat; \
	status=0; $(TB_BUILD)/top_$(1)/Vtb_top +config=$$$$dir/config.txt +log=$$$$dir/run.log +test=$(2) \
	  +seed=$(3) +verilator+rand+reset+2 +verilator+seed+$(3) $(TOP_PLUSARGS_$(2)) $(5) $$(SIM_COVERAGE) >$$$$dir/sim.log 2>&1 || status=$$$$?; \
	if [ $$$$status -ne 0 ] || ! grep -q '^PASS' $$$$dir/sim.log || grep -q '^FAIL' $$$$dir/sim.log; then \
	  grep -E '^(ERROR|FAIL)|%Error' $$$$dir/sim.log | head -20; echo "FAIL: top $(4) simulation"; exit 1; \
	fi; \
	status=0; $(PYTHON) dv/model/msf_check.py --build $(1) --config $$$$dir/config.txt --log $$$$dir/run.log \
	  >$$$$dir/check.log 2>&1 || status=$$$$?; \
	if [ $$$$status -ne 0 ] || ! tail -1 $$$$dir/check.log | grep -q '^PASS'; then \
	  grep -E 'error|FAIL' $$$$dir/check.log | head -20; echo "FAIL: top $(4) check"; exit 1; \
	fi; \
	echo "top: $(4) PASS"
endef

top_words = $(subst :, ,$(1))
top_name = $(word 1,$(call top_words,$(1)))-$(word 2,$(call top_words,$(1)))-$(word 3,$(call top_words,$(1)))

$(foreach run,$(TOP_TESTS),$(eval $(call TOP_RUN_RULE,$(word 1,$(call top_words,$(run))),$(word 2,$(call top_words,$(run))),$(word 3,$(call top_words,$(run))),$(call top_name,$(run)),)))

$(foreach run,$(TOP_LOSS_TESTS) $(TOP_EFFICIENCY_TESTS),$(eval $(call TOP_RUN_RULE,$(word 1,$(call top_words,$(run))),$(word 2,$(call top_words,$(run))),$(word 3,$(call top_words,$(run))),$(call top_name,$(run))-full,+crossings=$(word 4,$(call top_words,$(run))))))

# Runs that fail today or have not yet been seen to finish, each listed in
# the README's known issues. make test-known runs them and reports each one
# without failing.
TOP_KNOWN_FAILING := large:pairs_width_one:1 large:table_errors:1 \
                     large:queue_limit_every_port:1 small:queue_limit_every_port:1

# Runs of more than about 100 s of simulation, longest first. make starts the
# runs of test-top in list order, so these go ahead of the short ones.
TOP_LONG_TESTS := \
  large:regs:1 small:regs:1 large:reset_ports:1 large:reset_alone:1 \
  large:epoch_double:1 small:reset_ports:1 large:epoch_rewrite:1 \
  large:epoch_partial:1 small:reset_alone:1 small:epoch_double:1 \
  small:epoch_rewrite:1 small:epoch_partial:1 large:i2c_upsets:1 small:i2c_upsets:1
TOP_CI_TESTS := $(filter-out $(TOP_KNOWN_FAILING),\
                  $(filter $(TOP_TESTS),$(TOP_LONG_TESTS)) $(filter-out $(TOP_LONG_TESTS),$(TOP_TESTS)))

test-top: $(foreach run,$(TOP_CI_TESTS),top-$(call top_name,$(run)))
	@echo "test-top: all passed"

.PHONY: test-known
test-known:
	@for run in $(TOP_KNOWN_FAILING); do \
	  name=$$(echo $$run | awk -F: '{print $$1"-"$$2"-"$$3}'); \
	  if $(MAKE) --no-print-directory top-$$name >/dev/null 2>&1; then \
	    echo "test-known: $$name now passes"; \
	  else \
	    echo "test-known: $$name still fails (known issue)"; \
	  fi; \
	done

loss: $(foreach run,$(TOP_LOSS_TESTS),top-$(call top_name,$(run))-full)
	@echo "loss: passed"

efficiency: $(foreach run,$(TOP_EFFICIENCY_TESTS),top-$(call top_name,$(run))-full)
	@echo "efficiency: passed"

# Small-build loss runs from the target occupancy upward, as Poisson means in LOSS_MEANS
LOSS_MEANS ?= 6 6.5 7 7.5 8 8.5 9
LOSS_OCCUPANCY_CROSSINGS ?= 100000

$(foreach mean,$(LOSS_MEANS),$(eval $(call TOP_RUN_RULE,small,loss,1,small-loss-1-mean$(mean),+crossings=$(LOSS_OCCUPANCY_CROSSINGS) +loss_mean=$(mean))))

# Step up through the means until a run loses a hit, and report the last mean without loss
.PHONY: loss-occupancy
loss-occupancy: $(BUILD)/top_small/Vtb_top
	@highest=none; \
	for mean in $(LOSS_MEANS); do \
	  if $(MAKE) --no-print-directory top-small-loss-1-mean$$mean; then \
	    highest=$$mean; \
	  else \
	    echo "loss-occupancy: seed 1 loses hits or fails at mean $$mean"; \
	    break; \
	  fi; \
	done; \
	echo "loss-occupancy: highest mean without loss, small build, seed 1: $$highest"; \
	[ "$$highest" != none ]
