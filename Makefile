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

UNIT_TESTS := tb_al1_ram tb_al1_fifo tb_al1_rsp_buf tb_al1_atomic tb_al1_regs tb_al1_amo_alu
include dv/tests.mk

JOBS ?= $(shell nproc)

# Every test build is instrumented, and each test writes its own coverage data file, which
# make coverage merges. COVERAGE_FLAGS= on the command line builds without instrumentation.
COVERAGE_FLAGS ?= --coverage-line --coverage-user

# Every variable starts random (--x-initial unique with +verilator+rand+reset+2 at run time).
# The generated C++ is compiled without optimization: the testbench's inlined tasks make
# functions so large that an optimizing build takes many times longer than the tests.
SIM_BASE_FLAGS := --binary --timing --assert --timescale 1ns/1ps --x-assign unique \
  --x-initial unique -Wno-fatal -CFLAGS -O0 $(WAIVERS)
SIM_FLAGS := $(SIM_BASE_FLAGS) $(COVERAGE_FLAGS)

LINT_TARGETS := $(addprefix lint-,$(BUILDS))
ELAB_TARGETS := $(addprefix elab-,$(BUILDS))

.PHONY: all lint test coverage elab formal model synth pnr gates gates-reset mutants equiv clean check-macro-libs check-flow $(LINT_TARGETS) $(ELAB_TARGETS)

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

# merged line and branch coverage of rtl/ and the cover points of the test plan, over every test
# of the default lists, each sweep entry being name:build:overrides:tests
comma := ,
sweep_ids = $(foreach entry,$(SWEEP_BUILDS),$(addprefix $(word 1,$(subst :, ,$(entry)))/,\
  $(subst $(comma), ,$(lastword $(subst :, ,$(entry))))))
COVERAGE_TESTS = $(addprefix unit/,$(UNIT_TESTS)) $(addprefix large/,$(TESTS_LARGE)) \
  $(addprefix small/,$(TESTS_SMALL)) $(sweep_ids)

coverage:
	@test -f $(TEST_STAMP) || { echo "error: no complete run of make test in $(BUILD_DIR)/test" >&2; exit 1; }
	python3 scripts/coverage.py --results $(BUILD_DIR)/test/results --data $(BUILD_DIR)/test/coverage \
	  --waivers dv/coverage_waivers.txt --testplan doc/testplan.rst --out $(BUILD_DIR)/coverage \
	  --expect "$(COVERAGE_TESTS)"

# Every swept parameter value at the top level, one testbench build per entry of SWEEP_ALL, or
# only the entries named in SWEEP_ONLY. The builds carry no coverage instrumentation, because
# make coverage reads only the data of make test.
SWEEP_ONLY ?=
SWEEP_PARALLEL ?= 2
SWEEP_RUN := $(if $(SWEEP_ONLY),$(filter $(addsuffix :%,$(SWEEP_ONLY)),$(SWEEP_ALL)),$(SWEEP_ALL))

.PHONY: sweep
sweep:
	@$(if $(filter $(words $(SWEEP_ONLY)),$(words $(SWEEP_RUN))),,$(if $(SWEEP_ONLY),echo \
	  "error: SWEEP_ONLY names an entry that is not in SWEEP_ALL: $(SWEEP_ONLY)" >&2; exit 1))
	@OUT=$(BUILD_DIR)/sweep JOBS=$(JOBS) SEED=$(SEED) TEST_TIMEOUT=$(TEST_TIMEOUT) \
	  SIM_FLAGS='$(SIM_BASE_FLAGS)' BUILDS= SWEEP_BUILDS='$(SWEEP_RUN)' BUILD_PARALLEL=$(SWEEP_PARALLEL) \
	  bash scripts/run_tests.sh

# The macros are blackboxes read from the PDK's liberty files. read_slang infers flops and
# latches itself and leaves only combinational processes, which are lowered here without
# proc_prune, opt_expr and proc_dlatch. Those took most of the front end's time on the large
# build and change nothing that the checks below look at. A process left over would mean
# that a pass was needed, so it fails the run.
#
# check on the flattened design reports combinational loops, multiply driven nets and latches.
# An incomplete always_comb comes out of read_slang as a mux that feeds itself, so check
# reports it as a loop. Multiplexers of 4,096 bits or more (the write-combining and combining
# buffers) are handed to check as single-select $pmux cells, which are the same logic but
# which check models as every input bit reaching every output bit. Its exact model copies the
# whole port for every bit and took most of the run on those cells. The coarse model can only
# add loops, never hide one. A loop through one of these cells is marked as a possible false
# positive, and reporting it can take long, because every bit of the cell joins the loop.
#
# An undriven signal and a loop are also errors of make lint, where Verilator reports them as
# UNDRIVEN and UNOPTFLAT on the whole hierarchy, because read_slang ties a variable that
# nothing drives to x before check can see it.
elab_script = read_liberty -lib $(MACRO_LIBS); \
  read_slang --no-proc -f rtl/al1_$(1).f --top al1_top; \
  hierarchy -check -top al1_top; \
  proc_clean; proc_rmdead; proc_init; proc_rom; proc_mux; proc_clean; \
  select -assert-none p:*; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr; \
  flatten; \
  select -set wide t:$$mux r:WIDTH>=4096 %i; \
  setparam -set S_WIDTH 1 @wide; \
  chtype -set $$pmux @wide; \
  check -assert -nolatches

# both builds side by side
elab:
	@$(MAKE) --no-print-directory -j2 $(ELAB_TARGETS)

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

# Large build through the ORFS synthesis step, then setup and hold timing before placement. Every
# unit of al1_top stays a module of its own, and the report gives its cells, area and paths.
SYNTH_DIR := $(BUILD_DIR)/synth
SYNTH_JOBS ?= 2
ORFS = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(SYNTH_DIR)) NUM_CORES=$(SYNTH_JOBS) AL1_KEEP_UNITS=1

synth: check-flow
	$(ORFS) synth
	@rm -rf $(SYNTH_DIR)/timing && mkdir -p $(SYNTH_DIR)/timing
	AL1_BEFORE_PLACEMENT=1 $(ORFS) run RUN_SCRIPT=$(abspath syn/report.tcl) \
	  RUN_LOG_NAME_STEM=al1_timing AL1_REPORT_DIR=$(abspath $(SYNTH_DIR)/timing)
	python3 syn/summary.py synth --units --combining $(SYNTH_DIR)/timing

# One unit, or al1_top at reduced sizes, through the whole ORFS flow. PNR_UNIT names the top
# module and PNR_PARAMS overrides its parameters, for example PNR_PARAMS="CmbEntries 4".
# The run stops after synthesis, with its timing before placement, when the unit is past
# PNR_MAX_CELLS. PNR_STOP=cts stops after the clock tree, built without timing repair, and
# prints its insertion delay at both corners, in a folder of its own. PNR_STOP=synth stops after
# synthesis at any size, in a folder of its own, and fails on negative setup slack before
# placement, which holds every output to the port budget of the SDC.
PNR_UNIT ?= al1_epoch_mgr
PNR_PARAMS ?=
PNR_JOBS ?= 3
PNR_MAX_CELLS ?= 40000
PNR_STOP ?=
COMBINING_UNITS := al1_top al1_atomic
PNR_NAME = $(subst $(eval) ,_,$(strip $(PNR_UNIT) $(PNR_PARAMS)))
PNR_DIR = $(BUILD_DIR)/pnr/$(PNR_NAME)$(if $(filter cts,$(PNR_STOP)),_tree)$(if $(filter synth,$(PNR_STOP)),_synth)
PNR_RESULTS = $(PNR_DIR)/results/asap7/$(PNR_UNIT)/base
PNR_LOGS = $(PNR_DIR)/logs/asap7/$(PNR_UNIT)/base
ORFS_PNR = $(MAKE) --no-print-directory -C $(FLOW_HOME) DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(PNR_DIR)) NUM_CORES=$(PNR_JOBS) AL1_UNIT=$(PNR_UNIT) \
  AL1_PARAMS="$(PNR_PARAMS)"

pnr: check-flow
	@test -z "$(filter-out cts synth,$(PNR_STOP))" || { echo "error: PNR_STOP takes only cts or synth" >&2; exit 1; }
	$(ORFS_PNR) synth
	@rm -rf $(PNR_DIR)/synth_timing && mkdir -p $(PNR_DIR)/synth_timing
	AL1_BEFORE_PLACEMENT=1 $(ORFS_PNR) run RUN_SCRIPT=$(abspath syn/report.tcl) \
	  RUN_LOG_NAME_STEM=al1_timing AL1_REPORT_DIR=$(abspath $(PNR_DIR)/synth_timing)
	python3 syn/summary.py synth --ports \
	  $(if $(filter synth,$(PNR_STOP)),,--before-layout --max-cells $(PNR_MAX_CELLS)) \
	  $(if $(filter $(COMBINING_UNITS),$(PNR_UNIT)),--combining) $(PNR_DIR)/synth_timing
ifeq ($(PNR_STOP),cts)
	$(ORFS_PNR) cts SKIP_CTS_REPAIR_TIMING=1
	@rm -rf $(PNR_DIR)/tree && mkdir -p $(PNR_DIR)/tree
	AL1_TREE_ONLY=1 $(ORFS_PNR) run RUN_SCRIPT=$(abspath syn/layout_report.tcl) \
	  RUN_LOG_NAME_STEM=al1_tree AL1_REPORT_DIR=$(abspath $(PNR_DIR)/tree)
	@# the tree was built without repair, so a later run must build it again
	@rm -f $(PNR_RESULTS)/4_*
	python3 syn/summary.py layout --tree $(PNR_DIR)/tree
else ifneq ($(PNR_STOP),synth)
	$(ORFS_PNR) finish
	@rm -rf $(PNR_DIR)/layout && mkdir -p $(PNR_DIR)/layout
	$(ORFS_PNR) run RUN_SCRIPT=$(abspath syn/layout_report.tcl) RUN_LOG_NAME_STEM=al1_layout \
	  AL1_REPORT_DIR=$(abspath $(PNR_DIR)/layout)
	python3 syn/summary.py layout --route-metrics $(PNR_LOGS)/5_2_route.json \
	  --repair-logs $(PNR_LOGS)/4_1_cts.log $(PNR_LOGS)/5_1_grt.log -- $(PNR_DIR)/layout
endif

# Gate-level checks of the synthesized netlist of the layout run named by PNR_UNIT. gates-reset
# runs it from unknown state in Icarus with the ASAP7 cell models, and gates adds one top-level
# test of the large build with the netlist in place of the unit's RTL. Inputs named in
# GATES_KNOWN come from reset registers at the top level.
GATES_TEST ?= smoke
GATES_KNOWN_al1_epoch_mgr := ctrl_i
GATES_KNOWN_al1_mshr := cur_epoch_i
GATES_KNOWN_al1_data_banks := c_dop_i
GATES_KNOWN ?= $(GATES_KNOWN_$(PNR_UNIT))
# Payload outputs may stay unknown after reset. Each one travels under a valid of the same unit,
# copies a payload input, or is read from a table at an index input that the check leaves unknown.
GATES_PAYLOAD_al1_epoch_mgr := acq_cpl_o c_wave_epoch_o
GATES_PAYLOAD_al1_mshr := a_fill_line_o err_line_o c_fill_epoch_o c_fill_slot_o c_push_o
GATES_PAYLOAD_al1_tag_pipe := a_fill_index_o a_ret_wave_o a_ret_lanes_o a_rel_wave_o c_data_o
GATES_PAYLOAD_al1_data_banks := d_rsp_line_o e_slot_o e_slot_data_o w_amo_mask_o w_amo_data_o
GATES_PAYLOAD_al1_ret_path := rsp_o
GATES_PAYLOAD_al1_link := wd_index_o wd_src_o wd_done_index_o sent_tag_o sent_entry_o fill_o \
  d_rsp_data_o link_req_o link_wd_data_o link_wd_mask_o link_wd_last_o
GATES_PAYLOAD_al1_atomic := c_push_o c_amo_push_o int_o wd_data_o wd_mask_o sent_waves_o \
  sent_phases_o a_ret_line_o err_line_o c_ret_slot_o tag_free_index_o
GATES_PAYLOAD_al1_cmb_ctrl := c_push_o c_amo_push_o int_o wd_mask_o wd_pending_o sent_waves_o \
  sent_phases_o a_ret_line_o err_line_o c_ret_slot_o tag_free_index_o
GATES_PAYLOAD_al1_cmb_accum := read_index_o e_amo_o e_wide_o e_mask_o e_prior_o e_old_o \
  e_operand_o write_index_o
GATES_PAYLOAD_al1_amo_alu := result_o
GATES_PAYLOAD_al1_cmb_data := acc_data_o wd_data_o
GATES_PAYLOAD ?= $(GATES_PAYLOAD_$(PNR_UNIT))
GATES_DIR = $(BUILD_DIR)/gates/$(PNR_NAME)
GATES_NETLIST ?= $(PNR_DIR)/results/asap7/$(PNR_UNIT)/base/1_2_yosys.v

gates-reset: check-flow
	python3 dv/gates/gates.py reset --netlist $(GATES_NETLIST) --top $(PNR_UNIT) \
	  --out $(GATES_DIR)/reset --known $(GATES_KNOWN) --payload $(GATES_PAYLOAD) \
	  --macro-models $(MACRO_MODELS)

gates: gates-reset
	@test -z "$(PNR_PARAMS)" || { echo "error: the top-level test takes a unit laid out at the large build's sizes" >&2; exit 1; }
	python3 dv/gates/gates.py netlist --netlist $(GATES_NETLIST) --top $(PNR_UNIT) \
	  --out $(GATES_DIR)/netlist --macro-libs $(MACRO_LIBS)
	@mkdir -p $(GATES_DIR)/top
	$(VERILATOR) $(SIM_BASE_FLAGS) -j $(JOBS) --top-module tb_top -Mdir $(GATES_DIR)/top -o Vtb_top \
	  -f $(GATES_DIR)/netlist/sim.f > $(GATES_DIR)/top/build.log 2>&1 || \
	  { echo "error: testbench build failed, see $(GATES_DIR)/top/build.log" >&2; exit 1; }
	timeout $(TEST_TIMEOUT) $(GATES_DIR)/top/Vtb_top +verilator+seed+$(SEED) +verilator+rand+reset+2 \
	  +seed=$(SEED) +test=$(GATES_TEST) > $(GATES_DIR)/top/$(GATES_TEST).log 2>&1; \
	  status=$$?; tail -n 5 $(GATES_DIR)/top/$(GATES_TEST).log; test $$status -eq 0 && \
	  grep -q '^TEST PASSED' $(GATES_DIR)/top/$(GATES_TEST).log && \
	  ! grep -Eq '%Error|%Fatal|TEST FAILED' $(GATES_DIR)/top/$(GATES_TEST).log

check-flow:
	@test -n "$(FLOW_HOME)" || { echo "error: FLOW_HOME is not set, so the ORFS flow cannot run" >&2; exit 1; }

# Every row of dv/mutants.tsv and dv/planted_faults.tsv runs against its test in a copy of the
# repository under build/.
# One testbench per kind is built with all of its faults, each one selected by +mutant=<id>.
# MUTANTS="M017 M028" runs only the rows named.
MUTANTS ?=
mutants:
	@MUTANT_DIR=$(abspath $(BUILD_DIR)/mutants) JOBS=$(JOBS) SEED=$(SEED) TEST_TIMEOUT=$(TEST_TIMEOUT) \
	  SIM_FLAGS='$(SIM_BASE_FLAGS)' python3 scripts/mutants.py run $(MUTANTS)

# equivalence proofs (eqy scripts and sby miters) of the mutants in dv/eqy that no test can kill
equiv:
	@MUTANT_DIR=$(abspath $(BUILD_DIR)/mutants) python3 scripts/mutants.py prove

clean:
	rm -rf $(BUILD_DIR)
