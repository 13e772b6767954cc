# Goethite-XATTN build and test entry points. Tool commands are in tools/.

include tools/tools.mk
include tools/sim_build.mk

SEED ?= 1
JOBS ?= $(shell nproc)
# wall-clock limit of one test run, seconds; a run cut off by it fails
TEST_TIMEOUT ?= 900
BUILD ?= build
ASAP7_LIB_DIR ?= $(FLOW_HOME)/platforms/asap7/lib/NLDM

# DESIGN
RTL_LIST := rtl/gxa.f
ASSERT_LIST := rtl/assert.f

# modules linted and elaborated on their own, and the top level
UNIT_TOPS := gxa_fifo gxa_skid \
  gxa_sum_tree gxa_exp2 gxa_score_array gxa_softmax \
  gxa_csr gxa_irq gxa_ring_ctrl gxa_completion gxa_desc_fetch gxa_desc_check gxa_write_master \
  gxa_gather gxa_query_buf \
  gxa_fp32_add gxa_fp32_mul gxa_value_lane gxa_value_acc gxa_recip gxa_normalizer \
  gxa_req_arb gxa_beat_demux gxa_sequencer \
  gxa_dequant gxa_scale_buf gxa_tile_buf gxa_tile_half \
  gxa_read_port \
  gxa_top

# self-checking tests, each a folder dv/unit/NAME or dv/top/NAME with files.f
# and a testbench module tb_NAME
UNIT_TESTS := fifo \
  sum_tree exp2 score_array softmax \
  csr completion desc_check desc_fetch write_master \
  gather query_buf \
  fp32_arith value_lane value_acc recip normalizer \
  ref_model axi_mem \
  sequencer beat_demux \
  dequant tile_buf \
  score_flags softmax_pool score_tile \
  value_acc_reduced normalizer_reduced \
  top_smoke read_port
TOP_TESTS := top_single top_shapes top_back_to_back top_malformed top_masking top_corners \
  top_random top_reset top_util top_tiling top_timeout top_write_error top_stray \
  top_pooled_masked top_abort_states top_cpl_full top_irq top_case_query_drain \
  top_case_query_prefetch top_case_abort_running top_case_timeout_head \
  top_limit_heads top_limit_tokens top_read_rate top_value_faults top_subnormal \
  top_subnormal_fp8 top_faults_slice top_limit_small_values top_limit_counts \
  top_gqa_shapes top_gqa_copy top_gqa_malformed top_gqa_ends top_gqa_reduced top_gqa_reads \
  top_gqa_util
# failing tests kept in the suite, each listed in the README's known issues
KNOWN_FAIL :=

# these start from a random state of the whole design or of the unit
$(BUILD)/test/top_random.status: SIM_FLAGS += $(SIM_RANDOM_STATE) gxa_top
$(BUILD)/test/score_array.status: SIM_FLAGS += $(SIM_RANDOM_STATE) gxa_score_array
COVERAGE_RANDOM_STATE := top_random score_array top_faults_slice
# The longest top-level runs measure figures and add under 0.3% to coverage,
# so they run in the simulator only, to keep CI on two cores under two hours.
# top_gqa_reduced runs the reduced build, which the shared full-size coverage
# build cannot hold.
COVERAGE_SKIP := top_limit_counts top_faults_slice top_limit_tokens top_limit_heads top_util \
  top_random top_gqa_util top_gqa_reduced
# every test in one thread, since make runs them side by side
SIM_FLAGS += $(SIM_ONE_THREAD)
# the fault runs start from a random state as well
$(BUILD)/test/top_faults.status $(BUILD)/test/top_faults_slice.status: \
  SIM_FLAGS += $(SIM_RANDOM_STATE) gxa_top

# the reference model's cross-check against an independent NumPy implementation
MODEL_TESTS := crosscheck
ALL_TESTS := $(UNIT_TESTS) $(TOP_TESTS) $(MODEL_TESTS)

.PHONY: all lint elab test model formal synth clean tools-check crosscheck mutants coverage faults limit-max

all: lint elab test

# LINT
lint:
	@$(MAKE) -j$(JOBS) --no-print-directory $(addprefix $(BUILD)/lint/,$(addsuffix .ok,$(UNIT_TOPS)))

$(BUILD)/lint/%.ok: FORCE
	@mkdir -p $(dir $@)
	$(LINT_VERILATOR) rtl/lint.vlt -f $(RTL_LIST) --top-module $*
	$(LINT_VERILATOR) +define+GXA_REDUCED rtl/lint.vlt -f $(RTL_LIST) --top-module $*
	$(LINT_SLANG) -f $(RTL_LIST) --top $*
	$(LINT_SLANG) -DGXA_REDUCED -f $(RTL_LIST) --top $*
	$(LINT_VERILATOR) +define+GXA_REDUCED_SMALL rtl/lint.vlt -f $(RTL_LIST) --top-module $*
	$(LINT_SLANG) -DGXA_REDUCED_SMALL -f $(RTL_LIST) --top $*
	@touch $@

# ELABORATION
elab:
	@$(MAKE) -j$(JOBS) --no-print-directory $(addprefix $(BUILD)/elab/,$(addsuffix .ok,$(UNIT_TOPS)))

$(BUILD)/elab/%.ok: FORCE
	@mkdir -p $(dir $@)
	$(ELAB_CHECK) --top $* -f $(RTL_LIST) > $(BUILD)/elab/$*.log 2>&1 || (cat $(BUILD)/elab/$*.log; exit 1)
	@touch $@

# TESTS
test:
	@rm -rf $(BUILD)/test && mkdir -p $(BUILD)/test
	@$(MAKE) -k -j$(JOBS) --no-print-directory $(addprefix $(BUILD)/test/,$(addsuffix .status,$(ALL_TESTS))) || true
	@dv/summarize.sh $(BUILD)/test "$(ALL_TESTS)" "$(KNOWN_FAIL)"

test-%:
	@mkdir -p $(BUILD)/test
	@rm -f $(BUILD)/test/$*.status
	@$(MAKE) --no-print-directory $(BUILD)/test/$*.status || true
	@dv/summarize.sh $(BUILD)/test "$*" ""

$(BUILD)/test/%.status:
	@mkdir -p $(BUILD)/test
	@dir=$$(ls -d dv/unit/$* dv/top/$* 2>/dev/null | head -n 1); \
	if [ -z "$$dir" ]; then echo "FAIL no test folder" > $@; exit 1; fi; \
	timeout $(TEST_TIMEOUT) $(SIM_RUN) $(SIM_FLAGS) -f $$dir/files.f --top tb_$* \
	  > $(BUILD)/test/$*.log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q "TEST PASSED" $(BUILD)/test/$*.log; then echo PASS > $@; \
	else echo "FAIL exit $$rc" > $@; fi

# TIMING SLICES, outside CI
synth-slices:
	tools/synth_slice.sh gxa_sum_tree $(BUILD)/syn/slices syn/slice.sdc $(ASAP7_LIB_DIR) rtl/common.f rtl/score.f
	tools/synth_slice.sh gxa_exp2 $(BUILD)/syn/slices syn/slice.sdc $(ASAP7_LIB_DIR) rtl/common.f rtl/score.f

# REFERENCE MODEL CROSS-CHECK
$(BUILD)/crosscheck/gxa_ref_cli: dv/model/gxa_ref.c dv/model/gxa_ref_cli.c dv/model/gxa_ref.h
	@mkdir -p $(dir $@)
	$(CC) -O2 -std=c11 -Wall -Wextra -o $@ dv/model/gxa_ref.c dv/model/gxa_ref_cli.c -lm

$(BUILD)/test/crosscheck.status: $(BUILD)/crosscheck/gxa_ref_cli
	@mkdir -p $(BUILD)/test
	@python3 dv/model/crosscheck.py --cli $< --cases dv/tests/cases/crosscheck --jobs 300 --seed 1 \
	  > $(BUILD)/test/crosscheck.log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ]; then echo PASS > $@; else echo "FAIL exit $$rc" > $@; fi

crosscheck: $(BUILD)/test/crosscheck.status
	@cat $(BUILD)/test/crosscheck.log | tail -n 1; grep -q PASS $<

# FORMAL: every proof must finish with a pass; an undecided run fails
READ_PORT_PROOFS := prove_4x4 prove_2x2 prove_2x4 prove_4x2 cover_2x2 drain_2x2

.PHONY: formal-completion formal-read_port formal-drain-4x4

formal:
	@$(MAKE) -j2 --no-print-directory formal-completion formal-read_port

formal-completion:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/completion && $(FORMAL) -f -j $(JOBS) --prefix $(abspath $(BUILD))/formal/completion completion.sby

formal-read_port:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/read_port && $(FORMAL) -f -j $(JOBS) --prefix $(abspath $(BUILD))/formal/read_port read_port.sby \
	  $(READ_PORT_PROOFS)

# read port drain bound at 4 IDs and 4 slots, outside CI (7 minutes on the release tree)
formal-drain-4x4:
	@mkdir -p $(BUILD)/formal
	cd dv/formal/read_port && $(FORMAL) -f --prefix $(abspath $(BUILD))/formal/read_port read_port.sby drain_4x4

# RELEASE FLOW, outside CI
comma := ,
SYNTH_DEFINES := GXA_ASAP7_MACROS
SYNTH_UNITS := gxa_csr gxa_irq gxa_ring_ctrl gxa_completion gxa_desc_fetch gxa_desc_check \
  gxa_write_master gxa_read_port gxa_gather gxa_query_buf gxa_dequant gxa_tile_buf \
  gxa_score_array gxa_softmax gxa_value_acc gxa_normalizer gxa_sequencer gxa_beat_demux
# blocks laid out at full size (under 40,000 cells), at the reduced size and
# at the smaller reduced size
PNR_FULL := gxa_csr gxa_irq gxa_ring_ctrl gxa_beat_demux gxa_completion gxa_desc_check \
  gxa_desc_fetch gxa_write_master gxa_read_port gxa_gather gxa_query_buf gxa_dequant \
  gxa_sequencer gxa_normalizer gxa_value_lane
PNR_REDUCED := gxa_score_array gxa_softmax gxa_value_acc
PNR_SMALL := gxa_tile_buf

.PHONY: synth synth-units pnr gate-top

synth: synth-gxa_top

# The 1,024 value lanes and the eight sum trees are each built once and placed
# at every instance, at medium effort. Built flat, the full-size engine
# outgrew the memory of a 24 GiB machine.
synth-gxa_top synth-gxa_value_acc synth-gxa_score_array: export SYNTH_EFFORT = medium
synth-gxa_top: export SYNTH_KEEP_MODULES = gxa_value_lane gxa_sum_tree
synth-gxa_value_acc: export SYNTH_KEEP_MODULES = gxa_value_lane
synth-gxa_score_array: export SYNTH_KEEP_MODULES = gxa_sum_tree
# Full-size figures moved by tens of ps between runs of nearly the same RTL,
# so these builds aim at 90% of the period and keep the rest as margin.
synth-gxa_top synth-gxa_value_acc synth-gxa_score_array: export SYNTH_AIM = 0.90

synth-units:
	@$(MAKE) -k --no-print-directory $(addprefix synth-,$(SYNTH_UNITS))

synth-reduced-%:
	tools/synth.sh $* $(BUILD)/syn-reduced/$* syn/gxa.sdc $(SYNTH_DEFINES),GXA_REDUCED $(RTL_LIST)

synth-%:
	tools/synth.sh $* $(BUILD)/syn/$* syn/gxa.sdc $(SYNTH_DEFINES) $(RTL_LIST)

pnr:
	@$(MAKE) -k --no-print-directory $(addprefix pnr-,$(PNR_FULL)) \
	  $(addprefix pnr-reduced-,$(PNR_REDUCED)) $(addprefix pnr-small-,$(PNR_SMALL))

# BLOCK FLOW of $* in the build folders ending in $(1), with the defines $(2).
# Layout goes on after a timing miss in synthesis, because sign-off times the
# routed block; a synthesis run that fails leaves no netlist.
define block_flow
	tools/synth.sh $* $(BUILD)/syn$(1)/$* syn/gxa.sdc $(2) $(RTL_LIST) || test -f $(BUILD)/syn$(1)/$*/$*.v
	tools/pnr.sh $* $(BUILD)/pnr$(1)/$* $(BUILD)/syn$(1)/$*/$*.v
	$(EQUIV_RUN) $* $(BUILD)/eq$(1)/$* $(BUILD)/pnr$(1)/$*/results/asap7/$*/base/6_final.v \
	  $(BUILD)/syn$(1)/$*/stages $(2) $(BUILD)/syn$(1)/$*/sources.f
	tools/gatesim.sh $* $(BUILD)/syn$(1)/$*/$*.v $(BUILD)/gate$(1)/$*
endef

pnr-reduced-%:
	$(call block_flow,-reduced,$(SYNTH_DEFINES)$(comma)GXA_REDUCED)

pnr-small-%:
	$(call block_flow,-small,$(SYNTH_DEFINES)$(comma)GXA_REDUCED_SMALL)

# the reset check alone, on the netlist of an earlier synth-reduced-UNIT
gate-reduced-%:
	tools/gatesim.sh $* $(BUILD)/syn-reduced/$*/$*.v $(BUILD)/gate-reduced/$*

pnr-%:
	$(call block_flow,,$(SYNTH_DEFINES))

# Gate-level test of the reduced engine, from X, with the RAM macro models.
# The netlist is only simulated, so it is built at medium effort, and again
# only when the RTL is newer.
gate-top: $(BUILD)/syn-gate/gxa_top/gxa_top.v
	tools/gatesim_top.sh $< $(BUILD)/gate-top

$(BUILD)/syn-gate/gxa_top/gxa_top.v: $(wildcard rtl/*.sv rtl/*/*.sv rtl/*.f)
	SYNTH_EFFORT=medium tools/synth.sh gxa_top $(BUILD)/syn-gate/gxa_top syn/gxa.sdc \
	  $(SYNTH_DEFINES),GXA_REDUCED $(RTL_LIST) || test -f $@

# COVERAGE in Verilator over the unit and top-level tests, less KNOWN_FAIL and
# COVERAGE_SKIP. The top-level tests share one build, tb_top_all, and each run
# picks its test with +test=NAME.
COVERAGE_DIR := $(BUILD)/coverage
COVERAGE_UNITS := $(filter-out $(KNOWN_FAIL) $(COVERAGE_SKIP),$(UNIT_TESTS))
COVERAGE_TOPS := $(filter-out $(KNOWN_FAIL) $(COVERAGE_SKIP),$(TOP_TESTS))
COVERAGE_RUNS := $(COVERAGE_TOPS) $(COVERAGE_UNITS)
include tools/coverage.mk

.PHONY: coverage coverage-runs coverage-report

coverage:
	@rm -rf $(COVERAGE_DIR) && mkdir -p $(COVERAGE_DIR)
	@echo "left out of coverage: $(filter $(KNOWN_FAIL) $(COVERAGE_SKIP),$(TOP_TESTS) $(UNIT_TESTS))"
	@dv/coverage_lists.sh $(COVERAGE_DIR) "$(COVERAGE_UNITS)" "$(COVERAGE_TOPS)"
	@$(MAKE) -k -j$(JOBS) --no-print-directory coverage-runs || true
	@dv/summarize.sh $(COVERAGE_DIR) "$(COVERAGE_RUNS)" ""; rc=$$?; \
	$(MAKE) --no-print-directory coverage-report && exit $$rc

# the top-level runs come first, so their shared build starts first
coverage-runs: $(COVERAGE_RUNS:%=$(COVERAGE_DIR)/%.status)

# A run passes when it exits 0, prints TEST PASSED and writes its data.
define coverage_run
timeout $(TEST_TIMEOUT) $< $(COVERAGE_RUN) $(COVERAGE_DATA)$(COVERAGE_DIR)/$*.dat $(1) \
	  > $(COVERAGE_DIR)/$*.log 2>&1; rc=$$?; \
	if [ $$rc -eq 0 ] && grep -q "TEST PASSED" $(COVERAGE_DIR)/$*.log && [ -s $(COVERAGE_DIR)/$*.dat ]; \
	then echo PASS > $@; else echo "FAIL exit $$rc" > $@; fi
endef

$(COVERAGE_TOPS:%=$(COVERAGE_DIR)/%.status): $(COVERAGE_DIR)/%.status: $(COVERAGE_DIR)/top_all/model
	@$(call coverage_run,+test=$*)

$(COVERAGE_UNITS:%=$(COVERAGE_DIR)/%.status): $(COVERAGE_DIR)/%.status: $(COVERAGE_DIR)/%/model
	@$(call coverage_run)

$(COVERAGE_RANDOM_STATE:%=$(COVERAGE_DIR)/%.status): COVERAGE_RUN += $(COVERAGE_RANDOM_STATE_RUN)

# figures of the passed runs, again from the data of the last coverage run
coverage-report:
	@cd $(COVERAGE_DIR) && rm -f merged.dat *.info && \
	data=$$(for test in $(COVERAGE_RUNS); do grep -qsx PASS $$test.status && echo $$test.dat; done); \
	test -n "$$data" || { echo "COVERAGE FAILED: no test passed"; exit 1; }; \
	{ $(COVERAGE_MERGE) merged.dat $$data && $(COVERAGE_INFO) lines.info merged.dat && \
	  $(COVERAGE_BRANCH_INFO) branches.info merged.dat && $(COVERAGE_USER_INFO) points.info merged.dat; } \
	  > report.log 2>&1 || { cat report.log; echo "COVERAGE FAILED: merge or report"; exit 1; }
	@python3 dv/coverage_report.py $(COVERAGE_DIR)

# FAULT RUN: 2,000 jobs with the required fault rates, outside CI
faults:
	@mkdir -p $(BUILD)/test
	@rm -f $(BUILD)/test/top_faults.status
	@$(MAKE) --no-print-directory TEST_TIMEOUT=3600 $(BUILD)/test/top_faults.status || true
	@dv/summarize.sh $(BUILD)/test top_faults ""

# LARGEST JOB: every shape field at its limit, about 1.07 million cycles, outside CI
limit-max:
	@mkdir -p $(BUILD)/test
	@rm -f $(BUILD)/test/top_limit_max.status
	@$(MAKE) --no-print-directory TEST_TIMEOUT=3600 $(BUILD)/test/top_limit_max.status || true
	@dv/summarize.sh $(BUILD)/test top_limit_max ""

# MUTANTS: every row of the table on a copy of HEAD; fails on an unwaived
# survivor or an undecided row
mutants:
	MUTANT_JOBS=$(JOBS) MUTANT_TIMEOUT=$(TEST_TIMEOUT) dv/mutants/run.sh $(BUILD)/mutants

# front end of one module, which a mutated source must pass to count as built
mutant-front-%:
	$(LINT_SLANG) -f $(RTL_LIST) --top $*

# PROTOCOL MODEL, outside CI
model:
	$(MAKE) -C dv/model

clean:
	rm -rf $(BUILD)

FORCE:

tools-check:
	@for tool in $(TOOLS_NEEDED); do command -v $$tool >/dev/null || { echo "missing tool: $$tool"; exit 1; }; done
