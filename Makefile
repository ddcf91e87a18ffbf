# Mainz-TOE build and checks

SHELL := bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

TOP := mz_top
FULL_F := rtl/mz_full.f
LAYOUT_F := rtl/mz_layout.f
CHECKER_F := rtl/chk.f
SDC := syn/mz_top.sdc
LAYOUT_CONFIG := syn/config.mk

BUILDS := full layout formal
NPROC ?= $(shell nproc)
FLOW_HOME ?= /opt/orfs/flow
PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
SBY ?= sby
VERIBLE_FORMAT ?= verible-verilog-format
FORMAT_SOURCES = $(sort $(shell find rtl dv formal syn -name '*.sv' -o -name '*.svh'))

include tools/tools.mk
include syn/asap7.mk

export NPROC FLOW_HOME MZ_SLOW_CELL_LIBS MZ_FAST_CELL_LIBS MZ_MACRO_LIBS MZ_DONT_USE

# Test runner settings, read from the environment by the runners
export MZ_SIM_RUN := $(SIM_RUN)
export MZ_SIM_RANDOM_INIT := $(SIM_RANDOM_INIT)
export MZ_SIM_CACHE := $(SIM_CACHE)
export MZ_SIM_COMPILE := $(SIM_COMPILE)
export MZ_SIM_ERROR_PATTERN := $(SIM_ERROR_PATTERN)

LINT_WAIVERS := $(sort $(wildcard lint/*.vlt))
MACRO_MODELS := $(sort $(wildcard dv/macros/*.sv))
SLANG_ARGS := lint/slang.f

.PHONY: help lint test elab model synth pnr formal coverage mutants tool-versions clean

help:
	@echo "Targets:"
	@echo "  lint       formatter check, Verilator -Wall and slang on the full, layout and formal builds"
	@echo "  test       every test of dv/tests.list on $(NPROC) jobs, results in build/test/ (TESTS=... picks some)"
	@echo "  elab       design rule check of the full build (latches, loops, drivers)"
	@echo "  model      protocol models (model/run.sh)"
	@echo "  synth      full-size synthesis at the ASAP7 slow corner, reports in build/synth/"
	@echo "  pnr        layout-size synthesis, place and route, sign-off and equivalence in build/pnr/"
	@echo "  gate-test  fire_basic on the layout-size synthesized netlist, results in build/gate/"
	@echo "  gate-reset the same netlist from unknown state through reset, results in build/gate/"
	@echo "  formal     SymbiYosys over formal/*.sby, results in build/formal/"
	@echo "  coverage   line and branch coverage of the top-level tests in build/coverage/"
	@echo "  mutants    mutation runs of scripts/mutants/table.tsv in build/mutants/"
	@echo "  tool-versions  versions of the simulator, synthesis, router and equivalence checker"
	@echo "  clean      remove build/"
	@echo "Tools and versions: tools/README.rst"

# Lint every build and the full build with its checkers, each check a job of
# its own, and check the formatting of every source
LINT_BUILDS := $(BUILDS) full_chk
LINT_CHECKS := format $(foreach build,$(LINT_BUILDS),verilator-$(build) slang-$(build))
lint_lists = $(if $(filter full_chk,$(1)),$(MACRO_MODELS) -f $(FULL_F) -f $(CHECKER_F),$(MACRO_MODELS) -f rtl/mz_$(1).f)

.PHONY: $(addprefix lint-,$(LINT_CHECKS))

lint:
	@mkdir -p build/lint
	@$(MAKE) --no-print-directory -k -j $(NPROC) -O $(addprefix lint-,$(LINT_CHECKS)) \
	  && echo "lint: passed" || { echo "lint: FAILED"; exit 1; }

lint-format:
	@command -v $(VERIBLE_FORMAT) > /dev/null || { echo "lint: $(VERIBLE_FORMAT) is not on PATH"; exit 1; }
	@echo "lint: formatter check of $(words $(FORMAT_SOURCES)) files"
	@rm -rf build/lint/format && mkdir -p build/lint/format
	@printf '%s\n' $(FORMAT_SOURCES) | xargs -P $(NPROC) -I{} bash -c 'out=build/lint/format/$$(echo {} | tr / _); \
	  if ! $(VERIBLE_FORMAT) --verify_convergence {} > $$out 2> $$out.log; then \
	    cat $$out.log; echo "lint: formatter could not read {}"; exit 1; \
	  elif ! cmp -s {} $$out; then \
	    diff -u {} $$out | head -n 20; echo "lint: {} is not formatted"; exit 1; \
	  fi' && echo "lint: formatter check passed"

$(addprefix lint-verilator-,$(LINT_BUILDS)): lint-verilator-%:
	@echo "lint: Verilator on $*"
	@if $(VERILATOR) --lint-only -Wall --top-module $(TOP) $(LINT_WAIVERS) $(call lint_lists,$*) \
	     > build/lint/verilator_$*.log 2>&1; then \
	  echo "lint: Verilator on $* passed"; \
	else \
	  cat build/lint/verilator_$*.log; echo "lint: Verilator on $* FAILED"; exit 1; \
	fi

$(addprefix lint-slang-,$(LINT_BUILDS)): lint-slang-%:
	@echo "lint: slang on $*"
	@if $(SLANG) --top $(TOP) -f $(SLANG_ARGS) $(call lint_lists,$*) > build/lint/slang_$*.log 2>&1; then \
	  echo "lint: slang on $* passed"; \
	else \
	  cat build/lint/slang_$*.log; echo "lint: slang on $* FAILED"; exit 1; \
	fi

# TESTS selects tests by name (make test TESTS="unit_sess top_fire_basic")
TESTS ?=

test:
	$(PYTHON) dv/scripts/run_tests.py --list dv/tests.list --known dv/known_issues.list \
	  --jobs $(NPROC) --out build/test $(addprefix --only ,$(TESTS))

elab:
	$(call require_tool,$(SYN_EXE))
	@mkdir -p build/elab
	@echo "elab: design rules on $(FULL_F)"
	$(ELAB_LINT) 2>&1 | tee build/elab/elab.log
	@echo "elab: passed"

model:
	@test -f model/run.sh || { echo "error: model/run.sh is missing"; exit 1; }
	bash model/run.sh

synth:
	$(call require_tool,$(SYN_EXE))
	$(SYNTH) $(TOP) $(FULL_F) $(SDC) build/synth

# Layout size: synthesis, the stock flow, sign-off checks, equivalence. The
# block is laid out unit by unit (PNR_UNITS), each from the same settings and
# constraints, and PNR_UNITS=mz_top takes it whole.
PNR_UNITS ?= mz_host mz_txb mz_tmr mz_rx mz_tmpl mz_rtx mz_aes mz_ghash mz_trig mz_sess
PNR_TOP ?= $(TOP)
PNR_DIR := build/pnr/$(PNR_TOP)
PHYSICAL_CELLS = TAPCELL_ASAP7_75t_R FILLERxp5_ASAP7_75t_R FILLER_ASAP7_75t_R DECAPx1_ASAP7_75t_R \
  DECAPx2_ASAP7_75t_R DECAPx4_ASAP7_75t_R DECAPx6_ASAP7_75t_R DECAPx10_ASAP7_75t_R
PNR_LEF_DIR := build/pnr/lef
PNR_REGFILE_LEFS = $(foreach lef,$(MZ_MACRO_LEFS),$(if $(findstring /fakeregfile_,$(lef)),$(PNR_LEF_DIR)/$(notdir $(lef))))
PNR_FLOW_ARGS = DESIGN_CONFIG=$(CURDIR)/$(LAYOUT_CONFIG) \
  MZ_LAYOUT_TOP=$(PNR_TOP) \
  MZ_LAYOUT_LEF_DIR=$(CURDIR)/$(PNR_LEF_DIR) \
  WORK_HOME=$(CURDIR)/$(PNR_DIR)/flow \
  MZ_NETLIST=$(CURDIR)/$(PNR_DIR)/synth/$(PNR_TOP).v \
  NUM_CORES=$(NPROC)

# Each step writes its wall-clock seconds to the unit's times/ folder, also
# when it fails, and the report script reads them with the flow's figures.
PNR_TIMES := $(PNR_DIR)/times
pnr_timed = start=$$(date +%s); status=0; $(2) || status=$$?; \
  echo $$(( $$(date +%s) - start )) > $(PNR_TIMES)/$(1).txt; exit $$status

.PHONY: pnr-unit pnr-synth pnr-flow pnr-signoff pnr-report pnr-equiv

pnr:
	$(call require_tool,$(SYN_EXE))
	$(call require_tool,$(PNR_EXE))
	$(call require_tool,$(EQ_EXE))
	@for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit"; \
	  $(MAKE) --no-print-directory pnr-unit PNR_TOP=$$unit || { echo "pnr: $$unit FAILED"; exit 1; }; \
	done
	@echo "pnr: passed ($(PNR_UNITS))"

pnr-unit:
	rm -rf $(PNR_TIMES)
	@$(MAKE) --no-print-directory pnr-synth
	@$(MAKE) --no-print-directory pnr-flow
	@$(MAKE) --no-print-directory pnr-signoff
	@$(MAKE) --no-print-directory pnr-equiv
	@$(MAKE) --no-print-directory pnr-report
	@echo "pnr: $(PNR_TOP) passed"

pnr-synth:
	@mkdir -p $(PNR_TIMES)
	@{ git log -1 --format=%H -- rtl; git status --porcelain -- rtl | sed 's/^/changed: /'; } > $(PNR_DIR)/rtl_commit.txt
	@echo "pnr: synthesis of $(PNR_TOP) from $(LAYOUT_F) at the RTL of $$(head -n 1 $(PNR_DIR)/rtl_commit.txt)"
	@$(call pnr_timed,synthesis,$(PNR_SYNTH) $(PNR_TOP) $(LAYOUT_F) $(SDC) $(PNR_DIR)/synth)

# Register-file abstracts for the router, made from the platform's own
$(PNR_LEF_DIR)/%.lef: $(ASAP7_DIR)/lef/%.lef scripts/regfile_abstract.py
	@mkdir -p $(PNR_LEF_DIR)
	$(PYTHON) scripts/regfile_abstract.py $< $@

pnr-flow: $(PNR_REGFILE_LEFS)
	@mkdir -p $(PNR_TIMES)
	@test -f $(PNR_DIR)/synth/$(PNR_TOP).v || { echo "pnr: no netlist, run make pnr-synth first"; exit 1; }
	rm -rf $(PNR_DIR)/flow
	@echo "pnr: layout flow of $(PNR_TOP) on $(NPROC) cores, log in $(PNR_DIR)/flow.log"
	@$(call pnr_timed,flow,$(PNR_FLOW) $(PNR_FLOW_ARGS) 2>&1 | tee $(PNR_DIR)/flow.log)

pnr-signoff:
	@mkdir -p $(PNR_TIMES)
	rm -rf $(PNR_DIR)/signoff
	@$(call pnr_timed,signoff,$(PNR_SIGNOFF) MZ_SIGNOFF_DIR=$(CURDIR)/$(PNR_DIR)/signoff MZ_PHYSICAL_CELLS="$(PHYSICAL_CELLS)" > $(PNR_DIR)/signoff.log 2>&1)
	@grep '^signoff:' $(PNR_DIR)/signoff.log
	@grep -qx passed $(PNR_DIR)/signoff/result.txt || { echo "pnr: sign-off of $(PNR_TOP) FAILED"; exit 1; }

pnr-report:
	$(PYTHON) scripts/pnr_report.py --pnr $(PNR_DIR) --top $(PNR_TOP) --out $(PNR_DIR)/figures.txt \
	  --hold-limit-message '$(PNR_HOLD_LIMIT_MESSAGE)'

pnr-equiv:
	@mkdir -p $(PNR_TIMES)
	@$(call pnr_timed,equivalence,$(EQUIV_CHECK) $(PNR_TOP) $(LAYOUT_F) $(PNR_DIR)/signoff/$(PNR_TOP)_routed.v $(PNR_DIR)/equivalence $(PNR_DIR)/synth/stages)

# Gate level: the layout-size synthesized netlist with the cell models, in
# one plain fire test and one start from unknown state through reset
GATE_DIR := build/gate
GATE_NETLIST := build/pnr/$(TOP)/synth/$(TOP).v

.PHONY: gate-test gate-reset

$(GATE_NETLIST):
	$(call require_tool,$(SYN_EXE))
	$(SYNTH) $(TOP) $(LAYOUT_F) $(SDC) build/pnr/$(TOP)/synth

$(GATE_DIR)/%.f: dv/gate/tb_gate_%.f $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	@{ for model in $(MZ_CELL_MODELS); do echo "-v $$model"; done; \
	   echo "-f $<"; echo "$(GATE_NETLIST)"; } > $@

gate-test: $(GATE_DIR)/fire.f
	MZ_SIM_RUN='$(GATE_SIM_RUN)' $(PYTHON) dv/scripts/run_tests.py --list dv/gate/tests.list \
	  --known /dev/null --jobs 1 --out $(GATE_DIR)/fire --only gate_fire_basic

gate-reset: $(GATE_DIR)/reset.f
	MZ_SIM_RUN='$(GATE_SIM_RUN)' $(PYTHON) dv/scripts/run_tests.py --list dv/gate/tests.list \
	  --known /dev/null --jobs 1 --out $(GATE_DIR)/reset --only gate_reset_x

# Run every proof at once, at most FORMAL_JOBS at a time and the longest time
# limit first, so that the longest proof does not start last, and report each
FORMAL_JOBS ?= $(NPROC)

formal:
	@ls formal/*.sby > /dev/null 2>&1 || { echo "error: no formal/*.sby to run"; exit 1; }
	@mkdir -p build/formal
	@rm -f build/formal/*.result
	@for job in formal/*.sby; do \
	  echo "$$(awk '$$1 == "timeout" {print $$2}' $$job) $$(basename $$job .sby)"; \
	done | sort -k1,1nr -k2 | awk '{print $$NF}' | \
	  xargs -P $(FORMAL_JOBS) -I{} bash -c 'echo "formal: {} started"; \
	    if (cd formal && $(SBY) -f --prefix ../build/formal/{} {}.sby) > build/formal/{}.log 2>&1; \
	    then echo passed > build/formal/{}.result; echo "formal: {} passed"; \
	    else echo failed > build/formal/{}.result; tail -n 20 build/formal/{}.log; echo "formal: {} FAILED"; fi' ; \
	failed=0; passed=0; \
	for job in formal/*.sby; do \
	  name=$$(basename $$job .sby); \
	  if grep -qx passed build/formal/$$name.result 2> /dev/null; then passed=$$((passed + 1)); \
	  else failed=$$((failed + 1)); fi; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	test $$failed -eq 0

coverage:
	$(PYTHON) dv/scripts/coverage.py --list dv/tests.list --jobs $(NPROC) --out build/coverage

mutants:
	$(PYTHON) scripts/mutants/run.py --table scripts/mutants/table.tsv --list dv/tests.list \
	  --jobs $(NPROC) --out build/mutants

tool-versions:
	@$(TOOL_VERSIONS)

clean:
	rm -rf build

# S-box study: each realization in a SubBytes half-round stage
SBOX_DIR := build/sbox
SBOX_KINDS := composite table
SBOX_SHIPPED := composite
EQY ?= eqy

.PHONY: sbox-study sbox-proof

sbox-study:
	$(call require_tool,$(SYN_EXE))
	@mkdir -p $(SBOX_DIR)
	@for kind in $(SBOX_KINDS); do \
	  echo "sbox-study: synthesis of the $$kind stage"; \
	  $(SYNTH) mz_sbox_stage_$$kind syn/sbox/$$kind.f syn/sbox/mz_sbox_stage.sdc $(SBOX_DIR)/$$kind \
	    > $(SBOX_DIR)/$$kind.log 2>&1 || { tail -n 20 $(SBOX_DIR)/$$kind.log; echo "sbox-study: $$kind FAILED"; exit 1; }; \
	done
	$(PYTHON) syn/sbox/study.py --shipped $(SBOX_SHIPPED) --out $(SBOX_DIR)/study.txt \
	  $(foreach kind,$(SBOX_KINDS),$(kind)=$(SBOX_DIR)/$(kind)/summary.txt)

# S-box proofs: the reference table's spot checks, then each realization against it
sbox-proof:
	@mkdir -p $(SBOX_DIR)
	@echo "sbox-proof: reference table"
	@(cd formal/sbox && timeout 600 $(SBY) -f -d ../../$(SBOX_DIR)/figure figure.sby) > $(SBOX_DIR)/figure.log 2>&1 \
	  && grep -q "DONE (PASS" $(SBOX_DIR)/figure.log \
	  || { tail -n 20 $(SBOX_DIR)/figure.log; echo "sbox-proof: reference table FAILED"; exit 1; }
	@for kind in $(SBOX_KINDS); do \
	  echo "sbox-proof: $$kind realization"; \
	  (cd formal/sbox && timeout 600 $(EQY) -f -d ../../$(SBOX_DIR)/proof_$$kind $$kind.eqy) \
	    > $(SBOX_DIR)/proof_$$kind.log 2>&1 && grep -q "DONE (PASS" $(SBOX_DIR)/proof_$$kind.log \
	    || { tail -n 20 $(SBOX_DIR)/proof_$$kind.log; echo "sbox-proof: $$kind FAILED"; exit 1; }; \
	done
	@echo "sbox-proof: passed"
