# Masherbrum-CFO build and check targets

PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
BUILD     ?= build

TOP      := mcf_top
FILELIST := rtl/mcf_top.f
# Reduced build used for layout runs and formal work
REDUCED  := -GNUM_CHANNELS=4 -GINPUT_WORDS=8192 -GNUM_RETENTION=2
REDUCED_SLANG := -G NUM_CHANNELS=4 -G INPUT_WORDS=8192 -G NUM_RETENTION=2

export TMPDIR := /tmp

.PHONY: all ci lint lint-verilator lint-slang elab test test-units test-top synth clean

all: ci

ci: lint elab test

lint: lint-verilator lint-slang

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl -f $(FILELIST) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall -Irtl -f $(FILELIST) --top-module $(TOP) $(REDUCED)

lint-slang:
	$(SLANG) -Irtl -f $(FILELIST) --top $(TOP) -Wextra --error-limit=0
	$(SLANG) -Irtl -f $(FILELIST) --top $(TOP) -Wextra --error-limit=0 $(REDUCED_SLANG)

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -s syn/elab.ys
	$(PYTHON) syn/check_elab.py $(BUILD)/elab/elab.log

test:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/tests

test-units:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/tests/units

test-top:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/tests/top

clean:
	rm -rf $(BUILD)
