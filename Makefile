# Watzmann-ME build and test targets. Tool commands live in tools/.
include tools/tools.mk

TOP := wme_top
FILES := rtl/wme.f
BUILD := build
TESTS := dv/tests.list
VERILATOR ?= verilator
SLANG ?= slang

.PHONY: all lint test elab synth pnr clean

all: lint test elab

# Verilator -Wall and slang on the shipped build
lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) -f $(FILES)
	$(SLANG) --top $(TOP) -f $(FILES) --error-limit=50

# Unit and top-level tests in the simulator
test:
	dv/run_tests.sh $(TESTS) $(BUILD)/test $(FILTER)

# Structural check: no latch, loop, undriven or multiply driven net
elab:
	$(ELAB_RUN) $(TOP) $(FILES) $(BUILD)/elab

# Full-size synthesis and timing at the slow corner
synth:
	$(SYNTH_RUN) $(TOP) $(FILES) syn/wme_top.sdc $(BUILD)/synth

# Place and route (outside the per-landing CI)
pnr:
	$(PNR_RUN) syn/config.mk $(BUILD)/pnr

clean:
	rm -rf $(BUILD)
