# Masherbrum-CFO build and check targets

PYTHON    ?= python3
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys
STA       ?= sta
BUILD     ?= build
# Parallelism follows the cores this process may use (nproc honours taskset):
# pytest workers, C++ jobs of each Verilator build, mutant workers. In ci the
# mutants run beside the tests and the proofs on as many workers as there are
# cores, so that they can take up the cores that the other two leave idle.
JOBS        ?= $(shell nproc)
BUILD_JOBS  ?= $(shell echo $$(( ($(JOBS) + 3) / 4 )))
MUTANT_JOBS ?= $(JOBS)
# TEST_COVERAGE=1 instruments the test builds, which then go to build/$(TEST_TAG)
TEST_COVERAGE ?= 0
TEST_TAG  ?= sim

TOP      := mcf_top
FILELIST := rtl/mcf_top.f
# Reduced build used for layout runs and formal work
REDUCED  := -GNUM_CHANNELS=4 -GINPUT_WORDS=8192 -GNUM_RETENTION=2
REDUCED_SLANG := -G NUM_CHANNELS=4 -G INPUT_WORDS=8192 -G NUM_RETENTION=2

export TMPDIR := /tmp

# Synthesis to ASAP7 RVT at the slow corner
FLOW_HOME  ?= /opt/orfs/flow
SYNTH_DIR  := $(BUILD)/synth
ASAP7_LIBS := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYNTH_LIB_NAMES := asap7sc7p5t_AO_RVT_SS_nldm_211120 asap7sc7p5t_INVBUF_RVT_SS_nldm_220122 \
	asap7sc7p5t_OA_RVT_SS_nldm_211120 asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120 \
	asap7sc7p5t_SEQ_RVT_SS_nldm_220123
SYNTH_LIBS := $(addprefix $(SYNTH_DIR)/,$(addsuffix .lib,$(SYNTH_LIB_NAMES)))
SYNTH_UNITS ?= mcf_fft mcf_registers mcf_ingress mcf_scheduler mcf_derotator mcf_window_combiner \
	mcf_retention mcf_acquisition mcf_fine_estimator mcf_track_capture mcf_track_loop mcf_top
SYNTH_JOBS ?= 4
SYNTH_ENV = FLOW_HOME=$(FLOW_HOME) SYNTH_DIR=$(SYNTH_DIR) SYNTH_LIBS="$(SYNTH_LIBS)"

.PHONY: all ci lint lint-verilator lint-slang lint-format elab test test-units test-top coverage \
	coverage-report mutants formal synth gatesim pnr pnr-reset clean

all: ci

# The instrumented run is the only test run of ci: the tests run once with assertions
# on and coverage collected, and the report checks the figures. The tests, the proofs
# and the mutants run side by side, each sized from JOBS. Lint and elaboration run
# beside them instead of first, because their minute on one core would leave the
# second core idle on a two-core machine.
ci:
	$(MAKE) -j5 --output-sync=target --no-print-directory lint elab coverage formal mutants

lint: lint-verilator lint-slang lint-format

lint-format:
	@for file in rtl/*.v rtl/macros/*.v syn/pnr/*.v; do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "not Verible-formatted: $$file"; exit 1; }; \
	done

# Units built ahead of their wiring into the top, and the layout harnesses,
# are linted on their own
PNR_HARNESSES := mcf_fft_lane_pair mcf_fft_lane_stages mcf_fft_pipeline_end

lint-verilator:
	$(VERILATOR) --lint-only -Wall -Irtl -f $(FILELIST) --top-module $(TOP)
	$(VERILATOR) --lint-only -Wall -Irtl -f $(FILELIST) --top-module $(TOP) $(REDUCED)
	$(VERILATOR) --lint-only -Wall -Irtl -f rtl/divider.f --top-module mcf_divider
	$(VERILATOR) --lint-only -Wall -Irtl rtl/mcf_inverse_table.v --top-module mcf_inverse_table
	for top in $(PNR_HARNESSES); do \
	  $(VERILATOR) --lint-only -Wall -Irtl -f $(FILELIST) syn/pnr/$$top.v --top-module $$top || exit 1; \
	done

lint-slang:
	$(SLANG) -Irtl -f $(FILELIST) --top $(TOP) -Wextra -Werror --error-limit=0
	$(SLANG) -Irtl -f $(FILELIST) --top $(TOP) -Wextra -Werror --error-limit=0 $(REDUCED_SLANG)
	$(SLANG) -Irtl -f rtl/divider.f --top mcf_divider -Wextra -Werror --error-limit=0
	$(SLANG) -Irtl rtl/mcf_inverse_table.v --top mcf_inverse_table -Wextra -Werror --error-limit=0
	for top in $(PNR_HARNESSES); do \
	  $(SLANG) -Irtl -f $(FILELIST) syn/pnr/$$top.v --top $$top -Wextra -Werror --error-limit=0 || exit 1; \
	done

elab:
	mkdir -p $(BUILD)/elab
	$(YOSYS) -q -l $(BUILD)/elab/elab.log -s syn/elab.ys
	$(PYTHON) syn/check_elab.py $(BUILD)/elab/elab.log

# Testbenches with the same sources share one model, whose build is locked, so any
# test can go to any worker. conftest.py puts the slowest tests first and each worker
# takes one test at a time, so that no long run starts last.
test:
	MCF_COVERAGE=$(TEST_COVERAGE) MCF_BUILD_TAG=$(TEST_TAG) MCF_BUILD_JOBS=$(BUILD_JOBS) \
	  $(PYTHON) -m pytest -q -p no:cacheprovider -n $(JOBS) --dist load --maxschedchunk 1 \
	  --durations=30 dv/tests

coverage:
	rm -rf $(BUILD)/coverage
	$(MAKE) test TEST_COVERAGE=1 TEST_TAG=coverage
	$(MAKE) coverage-report

coverage-report:
	$(PYTHON) scripts/coverage_report.py $(BUILD)/coverage --uncovered $(BUILD)/coverage/uncovered.txt

test-units:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/tests/units

test-top:
	$(PYTHON) -m pytest -q -p no:cacheprovider dv/tests/top

mutants:
	$(PYTHON) scripts/run_mutants.py --jobs $(MUTANT_JOBS)

formal:
	cd formal && sby -f scheduler.sby

synth: $(SYNTH_LIBS)
	$(SYNTH_ENV) SYNTH_STAGE=elaborate $(YOSYS) -q -l $(SYNTH_DIR)/elaborate.log -c syn/synth.tcl
	$(MAKE) -j$(SYNTH_JOBS) $(addprefix $(SYNTH_DIR)/netlist_,$(addsuffix .v,$(SYNTH_UNITS)))
	$(SYNTH_ENV) $(STA) -no_init -no_splash -exit syn/timing.tcl > $(SYNTH_DIR)/timing.log
	$(PYTHON) syn/summarize.py $(SYNTH_DIR)

# Layout with the OpenROAD flow, one run per unit of syn/pnr/config.mk
# (make pnr PNR_UNIT=<run>, or every run in turn with PNR_UNIT=all)
PNR_UNIT  ?= all
PNR_UNITS ?= track_capture track_stale retention search_lane window_taps acquisition registers \
	divider accumulate estimator rotator derotator combiner ingress scheduler lane_pair reorder \
	input_memory track_loop first_stage lane_stages_2_3 lane_stage_5 lane_stages_6_9 pipeline_end
# Runs that other runs read as macros also write their abstract (LEF and
# Liberty per corner), so they must come before those runs
PNR_BLOCK_RUNS := $(shell sed -n 's/^PNR_BLOCK_RUNS *= *//p' syn/pnr/config.mk)
PNR_CORES ?= $(shell nproc)
PNR_DIR   := $(BUILD)/pnr
PNR_RUNS   = $(if $(filter all,$(PNR_UNIT)),$(PNR_UNITS),$(PNR_UNIT))
PNR_FLOW   = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk \
	PNR_REPO=$(CURDIR) NUM_CORES=$(PNR_CORES)
# Reset paths of the routed run, with the buffer tree that the flow built for
# rst_n, and hold through the outputs of the blocks that the run reads
PNR_RESET  = run RUN_SCRIPT=$(CURDIR)/syn/pnr/reset_report.tcl RUN_LOG_NAME_STEM=6_reset

pnr:
	@status=0; for unit in $(PNR_RUNS); do \
	  mkdir -p $(PNR_DIR)/$$unit; \
	  echo "pnr: $$unit, log in $(PNR_DIR)/$$unit/flow.log"; \
	  targets=all; \
	  case " $(PNR_BLOCK_RUNS) " in *" $$unit "*) targets="all generate_abstract";; esac; \
	  $(PNR_FLOW) PNR_UNIT=$$unit WORK_HOME=$(abspath $(PNR_DIR))/$$unit $$targets \
	    > $(PNR_DIR)/$$unit/flow.log 2>&1 \
	  && $(PNR_FLOW) PNR_UNIT=$$unit WORK_HOME=$(abspath $(PNR_DIR))/$$unit $(PNR_RESET) \
	    > $(PNR_DIR)/$$unit/reset.log 2>&1 \
	  || { echo "pnr: $$unit failed"; status=1; }; \
	done; \
	$(PYTHON) syn/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_RUNS)) && exit $$status

# Reset report and summary of finished layout runs, without laying them out again
pnr-reset:
	@status=0; for unit in $(PNR_RUNS); do \
	  $(PNR_FLOW) PNR_UNIT=$$unit WORK_HOME=$(abspath $(PNR_DIR))/$$unit $(PNR_RESET) \
	    > $(PNR_DIR)/$$unit/reset.log 2>&1 || { echo "pnr-reset: $$unit failed"; status=1; }; \
	done; \
	$(PYTHON) syn/pnr_report.py $(addprefix $(PNR_DIR)/,$(PNR_RUNS)) && exit $$status

# Gate-level run of the netlists of make synth in Icarus, from X (outside ci).
# GATESIM_UNITS without mcf_top runs only those units as gates and the rest as RTL.
GATESIM_UNITS ?= $(SYNTH_UNITS)

gatesim: $(addprefix $(SYNTH_DIR)/netlist_,$(addsuffix .v,$(GATESIM_UNITS)))
	FLOW_HOME=$(FLOW_HOME) $(PYTHON) dv/tests/gate/gatesim.py $(SYNTH_DIR) $^

$(SYNTH_DIR)/coarse.il: | $(SYNTH_LIBS)
	$(SYNTH_ENV) SYNTH_STAGE=elaborate $(YOSYS) -q -l $(SYNTH_DIR)/elaborate.log -c syn/synth.tcl

$(SYNTH_DIR)/netlist_%.v: $(SYNTH_DIR)/coarse.il
	$(SYNTH_ENV) SYNTH_STAGE=map SYNTH_UNIT=$* $(YOSYS) -q -l $(SYNTH_DIR)/map_$*.log -c syn/synth.tcl

$(SYNTH_DIR)/%.lib:
	mkdir -p $(SYNTH_DIR)
	if [ -f $(ASAP7_LIBS)/$*.lib.gz ]; then gunzip -c $(ASAP7_LIBS)/$*.lib.gz > $@; \
	else cp $(ASAP7_LIBS)/$*.lib $@; fi

clean:
	rm -rf $(BUILD)
