# Team tool commands

SIM_EXE := poppy
SYN_EXE := gatesyn
PNR_EXE := laypnr
EQ_EXE := eqcheck

TEAM_TOOLS := $(SIM_EXE) $(SYN_EXE) $(PNR_EXE) $(EQ_EXE)

# Fail early when a tool is missing
require_tool = @command -v $(1) >/dev/null 2>&1 || { echo "error: $(1) is not on PATH, so this step cannot run"; exit 1; }

# Simulation templates, filled in per test by the test runner
SIM_RUN = $(SIM_EXE) sim -f {filelist} --top {top} --seed {seed} {plusargs}
SIM_COMPILE = $(SIM_EXE) sim --lint-only -f {filelist} --top {top}
SIM_RANDOM_INIT = --two-state=random:{seed} --two-state-module {module}
SIM_CACHE = --cache {dir}
SIM_ERROR_PATTERN = ^(ERROR|FATAL):|concurrent assertion failed

# Gate-level runs of a netlist with the cell models, timing checks off
GATE_SIM_RUN = $(SIM_EXE) sim -nospecify -f {filelist} --top {top} --seed {seed} {plusargs}

# Design rule check of the whole design, macro models kept as boxes
ELAB_MACROS = $(foreach model,$(MACRO_MODELS),--ours $(model) --blackbox $(basename $(notdir $(model))))
ELAB_LINT = $(SYN_EXE) lint --top $(TOP) --rules chip --no-latches --portable $(ELAB_MACROS) -f $(FULL_F)

# Synthesis and equivalence hooks
SYNTH = tools/synth.sh
PNR_SYNTH = MZ_KEEP_MACROS=1 tools/synth.sh
# The check starts from two cycles of the active-high reset, and an unknown
# value of the RTL may be any value that the netlist holds
EQUIV_CHECK = MZ_EQUIV_RESET=rst MZ_EQUIV_X_DONT_CARE=1 tools/eqcheck.sh

# Stock layout flow run by the router, with its timing repair on the routed
# wires as a hook after detailed routing
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile OPENROAD_EXE=$(shell command -v $(PNR_EXE)) \
  POST_DETAIL_ROUTE_TCL=$(CURDIR)/tools/route_repair.tcl

# Message of a hold repair that stopped at its buffer limit
PNR_HOLD_LIMIT_MESSAGE := RSZ-0508

# Sign-off checks on the routed layout, run by the router in the flow
PNR_SIGNOFF = $(PNR_FLOW) $(PNR_FLOW_ARGS) run RUN_SCRIPT=$(CURDIR)/syn/signoff.tcl RUN_LOG_NAME_STEM=signoff

# Versions as the tools print them
TOOL_VERSIONS = for tool in $(TEAM_TOOLS); do $$tool --version 2>&1 | head -n 1; done
