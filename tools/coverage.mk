# Coverage models in Verilator. COVERAGE_DIR/NAME/files.f lists the sources of
# testbench tb_NAME, and COVERAGE_DIR/NAME/model is its built model.

COVERAGE_VERILATE = verilator --cc --exe --main --timing --assert --coverage-line --coverage-user \
  --x-initial unique --timescale 1ns/1ps -Wno-fatal -Wno-lint -Wno-style tools/coverage.vlt

# run arguments: seed, random initial state, data file
COVERAGE_RUN = +verilator+seed+$(SEED)
COVERAGE_RANDOM_STATE_RUN = +verilator+rand+reset+2
COVERAGE_DATA = +verilator+coverage+file+

# reports: merge the data files, then write lcov files of every point, the
# branches alone and the user points alone
COVERAGE_MERGE = verilator_coverage --write
COVERAGE_INFO = verilator_coverage --write-info
COVERAGE_BRANCH_INFO = verilator_coverage --filter-type branch --write-info
COVERAGE_USER_INFO = verilator_coverage --filter-type user --write-info

# The runtime library is the same for every model, so it is compiled once,
# in the folder of an empty model, and linked into each.
COVERAGE_RUNTIME := $(COVERAGE_DIR)/runtime
COVERAGE_RUNTIME_CLASSES := verilated verilated_cov verilated_covergroup verilated_dpi \
  verilated_threads verilated_timing
COVERAGE_RUNTIME_OBJS = $(COVERAGE_RUNTIME_CLASSES:%=$(abspath $(COVERAGE_RUNTIME))/%.o)

$(COVERAGE_RUNTIME)/runtime.ok:
	@mkdir -p $(@D) && echo 'module tb_runtime; initial #1 $$finish; endmodule' > $(@D)/tb_runtime.sv
	@$(COVERAGE_VERILATE) --top-module tb_runtime $(@D)/tb_runtime.sv --Mdir $(@D) > $(@D)/build.log 2>&1 \
	  || { cat $(@D)/build.log; exit 1; }
	+@$(MAKE) -s -C $(@D) -f Vtb_runtime.mk OPT_GLOBAL=-O1 VM_GLOBAL_FAST="$(COVERAGE_RUNTIME_CLASSES)" \
	  VM_GLOBAL_SLOW= $(COVERAGE_RUNTIME_CLASSES:%=%.o) >> $(@D)/build.log 2>&1 || { cat $(@D)/build.log; exit 1; }
	@touch $@

# Verilator inlines a whole test body into one coroutine of up to 150,000
# lines, which GCC takes over ten minutes to compile at -O1 and about one at
# -O0. The files holding initial blocks are moved to the -O0 list for that
# reason, and the rest of the model is built at -O1.
$(COVERAGE_DIR)/%/model: $(COVERAGE_DIR)/%/files.f | $(COVERAGE_RUNTIME)/runtime.ok
	@rm -rf $(@D)/obj $@
	@$(COVERAGE_VERILATE) --top-module tb_$* -f $< --Mdir $(@D)/obj -o model \
	  > $(@D)/build.log 2>&1 || { tail -n 20 $(@D)/build.log; exit 1; }
	@cd $(@D)/obj && bodies=$$(grep -l '^VlCoroutine .*_eval_initial__' *.cpp | grep -v '__Slow\.cpp$$' \
	  | sed 's/\.cpp$$//' | tr '\n' ' '); \
	printf 'VM_CLASSES_FAST := $$(filter-out %s,$$(VM_CLASSES_FAST))\nVM_CLASSES_SLOW += %s\n' \
	  "$$bodies" "$$bodies" >> Vtb_$*_classes.mk
	+@$(MAKE) -s -C $(@D)/obj -f Vtb_$*.mk OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1 \
	  VM_GLOBAL_FAST= VM_GLOBAL_SLOW= LOADLIBES="$(COVERAGE_RUNTIME_OBJS)" \
	  >> $(@D)/build.log 2>&1 || { grep -m 5 error $(@D)/build.log; exit 1; }
	@ln -s obj/model $@
