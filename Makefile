BUILDS := large small
BUILD_DIR := build
SEED ?= 1
TEST_TIMEOUT ?= 600

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

MACROS := fakeram7_256x256 fakeram7_64x256 fakeregfile_64x64 fakeregfile_128x64
MACRO_MODELS := $(foreach macro,$(MACROS),dv/macros/$(macro).sv)
MACRO_LIBS := $(foreach macro,$(MACROS),$(FLOW_HOME)/platforms/asap7/lib/NLDM/$(macro).lib)
WAIVERS := rtl/lint/verilator.vlt

# A width cast in parameterized code is needed at other parameter values, even where slang
# finds it useless at the values of one build.
SLANG_WAIVERS := -Wno-useless-cast

UNIT_TESTS := tb_al1_ram tb_al1_fifo tb_al1_rsp_buf tb_al1_atomic
include dv/tests.mk

JOBS ?= $(shell nproc)

# Every test build is instrumented, and each test writes its own coverage data file, which
# make coverage merges. COVERAGE_FLAGS= on the command line builds without instrumentation.
COVERAGE_FLAGS ?= --coverage-line --coverage-user

# Every variable starts random (--x-initial unique with +verilator+rand+reset+2 at run time).
# The generated C++ is compiled without optimization: the testbench's inlined tasks make
# functions so large that an optimizing build takes many times longer than the tests.
SIM_FLAGS := --binary --timing --assert --timescale 1ns/1ps --x-assign unique \
  --x-initial unique -Wno-fatal -CFLAGS -O0 $(WAIVERS) $(COVERAGE_FLAGS)

LINT_TARGETS := $(addprefix lint-,$(BUILDS))
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))

.PHONY: all lint test coverage elab formal model synth mutants clean check-macro-libs $(LINT_TARGETS) $(ELAB_TARGETS)

all: lint test elab

lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint-%:
	$(VERILATOR) --lint-only -Wall --timing $(WAIVERS) -f rtl/al1_$*.f $(MACRO_MODELS) \
	  --top-module al1_top
	$(SLANG) -q -Wextra -Werror $(SLANG_WAIVERS) --error-limit 0 -f rtl/al1_$*.f $(MACRO_MODELS) --top al1_top

# The stamp marks a full run of the default test lists, which is what make coverage reads.
TEST_STAMP := $(BUILD_DIR)/test/results/complete
TEST_SUBSET := $(filter command line,$(foreach var,BUILDS UNIT_TESTS TESTS_LARGE TESTS_SMALL \
  TESTS_large TESTS_small COVERAGE_FLAGS,$(origin $(var))))

test:
	@OUT=$(BUILD_DIR)/test JOBS=$(JOBS) SEED=$(SEED) TEST_TIMEOUT=$(TEST_TIMEOUT) SIM_FLAGS='$(SIM_FLAGS)' \
	  UNIT_TESTS='$(UNIT_TESTS)' BUILDS='$(BUILDS)' TESTS_large='$(TESTS_LARGE)' \
	  TESTS_small='$(TESTS_SMALL)' bash scripts/run_tests.sh
	@$(if $(TEST_SUBSET),,touch $(TEST_STAMP))

$(TEST_STAMP):
	$(MAKE) test

# merged line and branch coverage of rtl/ and the cover points of the test plan
coverage: $(TEST_STAMP)
	python3 scripts/coverage.py --results $(BUILD_DIR)/test/results --data $(BUILD_DIR)/test/coverage \
	  --waivers dv/coverage_waivers.txt --testplan doc/testplan.rst --out $(BUILD_DIR)/coverage

# every swept parameter value at the top level, one testbench build per entry of SWEEP_ALL
.PHONY: sweep
sweep:
	@OUT=$(BUILD_DIR)/sweep JOBS=$(JOBS) SEED=$(SEED) TEST_TIMEOUT=$(TEST_TIMEOUT) SIM_FLAGS='$(SIM_FLAGS)' \
	  BUILDS= SWEEP_BUILDS='$(SWEEP_ALL)' bash scripts/run_tests.sh

# The macros are blackboxes read from the PDK's liberty files. check on the flattened design
# reports combinational loops, undriven and multiply driven nets. A loop search on the bit-level
# netlist is not run: on the design with the combining buffer it needs more than 20 GB.
elab_script = read_liberty -lib $(MACRO_LIBS); \
  read_slang -f rtl/al1_$(1).f --top al1_top; \
  hierarchy -check -top al1_top; \
  proc; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; \
  flatten; \
  check -assert -nolatches

elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%: check-macro-libs
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -p '$(call elab_script,$*)'

check-macro-libs:
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set, so the ASAP7 macro liberty files cannot be read" >&2; exit 1; }
	@for lib in $(MACRO_LIBS); do \
	  test -f $$lib || { echo "error: $$lib not found" >&2; exit 1; }; \
	done

# every proof in dv/formal, side by side
formal:
	@OUT=$(BUILD_DIR)/formal JOBS=$(JOBS) bash scripts/run_formal.sh

model:
	$(MAKE) -C model BUILD_DIR=$(abspath $(BUILD_DIR)/model)

# large build through the ORFS synthesis step, then slow-corner timing before placement
SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_JOBS ?= 2
ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(SYNTH_DIR)) NUM_CORES=$(SYNTH_JOBS)

synth:
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set, so the ORFS flow cannot run" >&2; exit 1; }
	$(ORFS) synth
	@rm -rf $(SYNTH_DIR)/timing && mkdir -p $(SYNTH_DIR)/timing
	$(ORFS) run RUN_SCRIPT=$(abspath syn/report.tcl) RUN_LOG_NAME_STEM=al1_timing \
	  AL1_REPORT_DIR=$(abspath $(SYNTH_DIR)/timing)
	python3 syn/summary.py $(SYNTH_DIR)/timing

# every row of dv/mutants.tsv, each applied to its own copy of the repository
mutants:
	MUTANT_DIR=$(abspath $(BUILD_DIR)/mutants) TEST_TIMEOUT=$(TEST_TIMEOUT) python3 scripts/mutants.py run-all

clean:
	rm -rf $(BUILD_DIR)
