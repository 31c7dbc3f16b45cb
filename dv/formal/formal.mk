# Medway-SF formal proofs

FORMAL_SBY := $(sort $(wildcard dv/formal/*.sby))

.PHONY: formal

formal:
	$(PYTHON) scripts/formal.py --build $(BUILD)/formal --jobs $(JOBS) $(FORMAL_SBY)
