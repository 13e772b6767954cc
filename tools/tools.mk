# Tool bindings. Everything outside tools/ refers only to these variables.

# simulator: SIM_RUN FILES --top TB runs one testbench and exits non-zero on an error
SIM_RUN = poppy sim --timescale 1ns/1ps --seed $(SEED)
SIM_RANDOM_STATE = --two-state=random:$(SEED) --two-state-module
SIM_DEFINE = +define+
SIM_ONE_THREAD = --threads 1

# elaboration check: refuses latches, loops, undriven and multiply driven nets
ELAB_CHECK = gatesyn lint --rules chip --no-latches

# synthesis and timing of one top, see tools/synth.tcl
SYNTH = gatesyn
SYNTH_LIBS_SLOW = $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm*.lib*)

# equivalence: the tool, and the script that proves a routed netlist against its RTL
EQUIV = eqcheck
EQUIV_RUN = tools/eqcheck.sh

# place and route binary handed to the layout flow
PNR_EXE = /usr/local/bin/laypnr

# open tools
LINT_VERILATOR = verilator --lint-only -Wall
LINT_SLANG = slang --quiet --allow-toplevel-iface-ports
FORMAL = sby

# every tool above must be on PATH; a missing one fails the build
TOOLS_NEEDED = poppy gatesyn verilator slang
