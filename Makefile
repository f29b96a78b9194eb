SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
MAKEFLAGS += --no-builtin-rules --output-sync=target

# yosys hangs in abc when TMPDIR is long
export TMPDIR := /tmp

CONFIGS := server edge x_small x_large x_wide x_narrow
ELAB_CONFIGS := server edge
SYNTH_CFG ?= server

RTL ?= rtl
BUILD ?= build
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 300
MUTANT_TIMEOUT ?= 300
MUTANT_PROOF_TIMEOUT ?= 2400
MUTANT_PROOF_JOBS ?= 2
FORMAL_TIMEOUT ?= 600
FORMAL_JOBS ?= 4
FORMAL_FAULT_TIMEOUT ?= 1800
FORMAL_DEEP_TIMEOUT ?= 1800
COVERAGE_TIMEOUT ?= 300

# compile jobs of one testbench build; the runners build several at once
TB_BUILD_JOBS ?= 2
export TB_BUILD_JOBS

# mutant builds compile the model without optimisation, because each one runs a single short test
MUTANT_TB_FLAGS ?= --MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

# coverage builds measure rtl/ alone, because the config file switches the testbench and checkers off
COVERAGE_TB_FLAGS ?= --coverage-line dv/coverage/coverage.vlt

# units whose mutant rows run in ci
MUTANT_UNITS ?= opq agen tlb trk ldal stb axi

PYTHON ?= python3
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
STA ?= sta

VERILATOR_LINT := $(VERILATOR) --lint-only --quiet-stats -Wall --top-module dvl_top -I$(RTL)
VERILATOR_TB := $(VERILATOR) --binary --timing --assert -Wno-fatal -j $(TB_BUILD_JOBS) \
	--x-assign unique --x-initial unique --top-module dvl_tb_top -I$(RTL)

# asap7 slow corner, rvt
ASAP7_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
ASAP7_LIBS := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 OA_RVT_SS_nldm_211120 \
	SIMPLE_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123
SYNTH_DIR := $(BUILD)/synth

.PHONY: all lint elab test perf model synth mutants mutant-proofs tb clean

all: lint elab test

# lint

LINT_TARGETS := $(CONFIGS:%=lint-verilator-%) $(CONFIGS:%=lint-slang-%) lint-checkers
.PHONY: $(LINT_TARGETS)

lint: $(LINT_TARGETS)
	@echo "lint: $(words $(LINT_TARGETS)) steps clean"

$(CONFIGS:%=lint-verilator-%): lint-verilator-%:
	$(VERILATOR_LINT) -F $(RTL)/dvl_$*.f $(RTL)/dvl_lint.vlt

$(CONFIGS:%=lint-slang-%): lint-slang-%:
	$(SLANG) -q -Wextra -Werror -F $(RTL)/dvl_$*.f --top dvl_top

lint-checkers:
	@test -n "$(wildcard dv/checkers/*.sv)" || { echo "lint: no checkers in dv/checkers"; exit 1; }
	$(VERILATOR_LINT) --assert -F $(RTL)/dvl_server.f $(RTL)/dvl_lint.vlt $(wildcard dv/checkers/*.vlt) \
		$(sort $(wildcard dv/checkers/*.sv))

# elaboration checks

ELAB_TARGETS := $(ELAB_CONFIGS:%=elab-%)
.PHONY: $(ELAB_TARGETS)

elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%:
	@mkdir -p $(BUILD)/elab
	$(PYTHON) scripts/elab.py --yosys $(YOSYS) --config $(RTL)/dvl_$*.f --log $(BUILD)/elab/$*.log

# simulation

tb:
	@test -n "$(CFG)" || { echo "tb: set CFG"; exit 1; }
	@test -f dv/tb.f || { echo "tb: dv/tb.f is missing"; exit 1; }
	@mkdir -p $(or $(TB_DIR),$(BUILD)/tb_$(CFG))
	$(VERILATOR_TB) -F $(RTL)/dvl_$(CFG).f -F dv/tb.f $(RTL)/dvl_lint.vlt --Mdir $(or $(TB_DIR),$(BUILD)/tb_$(CFG)) $(TB_FLAGS)

# the performance runs are part of the test target, because a missed target fails it
test:
	$(PYTHON) scripts/regress.py --list dv/tests/regress.txt dv/tests/perf.txt --known dv/tests/known_issues.txt \
		--rtl $(RTL) --build $(BUILD) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --tally $(BUILD)/logs/tally.txt \
		--perf $(BUILD)/perf/results.txt

perf:
	$(PYTHON) scripts/regress.py --list dv/tests/perf.txt --known dv/tests/known_issues.txt \
		--rtl $(RTL) --build $(BUILD) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --perf $(BUILD)/perf/results.txt

model:
	dv/murphi/run.sh $(BUILD)/murphi

# qemu expectation files of the bare-metal programs, outside CI (needs gcc-riscv64-unknown-elf and qemu-system-misc)
cases:
	$(PYTHON) dv/tests/cases/run_cases.py

mutants:
	$(PYTHON) scripts/mutants.py run --table dv/mutants/mutants.tsv --build $(BUILD)/mutants \
		--timeout $(MUTANT_TIMEOUT) --jobs $(JOBS) --tb-flags '$(MUTANT_TB_FLAGS)' \
		$(if $(strip $(MUTANT_UNITS)),--units $(MUTANT_UNITS))

# eqy proofs of the mutant rows marked equivalent
mutant-proofs:
	$(PYTHON) scripts/mutants.py prove --table dv/mutants/mutants.tsv --build $(BUILD)/mutant-proofs \
		--jobs $(MUTANT_PROOF_JOBS) --timeout $(MUTANT_PROOF_TIMEOUT)

# proofs of dv/formal at small sizes
.PHONY: formal formal-deep formal-faults

formal:
	$(PYTHON) dv/formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)

# the store buffer proofs of dv/formal/deep.txt, too long for ci
formal-deep:
	$(PYTHON) dv/formal/run.py --deep --build $(BUILD)/formal-deep --jobs $(FORMAL_JOBS) --timeout $(FORMAL_DEEP_TIMEOUT)

# the one-line faults of dv/formal/faults.tsv, each on a copy of rtl/, outside CI
formal-faults:
	$(PYTHON) dv/formal/faults.py --build $(BUILD)/formal-faults --jobs $(FORMAL_JOBS) --timeout $(FORMAL_FAULT_TIMEOUT)

.PHONY: coverage

coverage:
	$(PYTHON) scripts/coverage.py --runs dv/coverage/runs.txt --exclusions dv/coverage/exclusions.txt \
		--cover-points dv/coverage/cover_points.txt --rtl $(RTL) --build $(BUILD)/coverage --jobs $(JOBS) \
		--timeout $(COVERAGE_TIMEOUT) --tb-flags '$(COVERAGE_TB_FLAGS)'

# synthesis and timing, slow corner

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)/lib
	for name in $(ASAP7_LIBS); do \
		source=$$(ls $(ASAP7_LIB_DIR)/asap7sc7p5t_$$name.lib*); \
		zcat -f $$source > $(SYNTH_DIR)/lib/$$name.lib; \
	done
	SYNTH_FILELIST=$(RTL)/dvl_$(SYNTH_CFG).f SYNTH_DIR=$(SYNTH_DIR) \
		SYNTH_LIBS="$(ASAP7_LIBS:%=$(SYNTH_DIR)/lib/%.lib)" \
		$(YOSYS) -l $(SYNTH_DIR)/yosys.log -c syn/synth.tcl > /dev/null
	$(PYTHON) syn/ramstub.py $(SYNTH_DIR) dvl_top.v > $(SYNTH_DIR)/ramstub.log
	SYNTH_DIR=$(SYNTH_DIR) SYNTH_LIBS="$(ASAP7_LIBS:%=$(SYNTH_DIR)/lib/%.lib) $$(cat $(SYNTH_DIR)/ram_libs.txt)" \
		$(STA) -no_init -exit syn/sta.tcl | tee $(SYNTH_DIR)/sta.log
	cat $(SYNTH_DIR)/stat.txt $(SYNTH_DIR)/timing.txt > $(SYNTH_DIR)/report.txt
	@grep -q "^setup slack met" $(SYNTH_DIR)/timing.txt || { echo "synth: setup slack negative or not reported"; exit 1; }
	@grep -q "^reset setup slack" $(SYNTH_DIR)/timing.txt || { echo "synth: no setup path from rst reported"; exit 1; }
	@grep -q "^reset hold slack" $(SYNTH_DIR)/timing.txt || { echo "synth: no hold path from rst reported"; exit 1; }
	@echo "synth: report in $(SYNTH_DIR)/report.txt"

# layout of a reduced build with the OpenROAD flow, unit by unit, and the gate-level checks of the
# synthesized top (outside CI)

PNR_CFG ?= x_small
PNR_UNITS ?= axi opq tlb trk ldal agen stb
PNR_UNIT ?= top
PNR_CORES ?= 2
PNR_TEST ?= us_store
PNR_SEED ?= 32
PNR_ARGS ?= +OPS=40
# units whose nets keep the committed budgets in make pnr-budgets, because they were laid out with them
PNR_BUDGET_KEEP ?= trk ldal stb axi
PNR_DIR = $(abspath $(BUILD))/pnr
PNR_WORK = $(PNR_DIR)/$(PNR_CFG)_$(PNR_UNIT)
PNR_RESULTS = $(PNR_WORK)/results/asap7/dvl_$(PNR_CFG)_$(PNR_UNIT)/base
PNR_NETLIST = $(PNR_DIR)/$(PNR_CFG)_top/results/asap7/dvl_$(PNR_CFG)_top/base/1_2_yosys.v
PNR_GATE = $(PNR_DIR)/gate_$(PNR_CFG)
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) --no-print-directory -C $(FLOW_HOME) \
	DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk WORK_HOME=$(PNR_WORK) PNR_CFG=$(PNR_CFG) PNR_UNIT=$(PNR_UNIT) \
	NUM_CORES=$(PNR_CORES)
PNR_PARAMS = $(shell sed -n 's/^-G//p' $(RTL)/dvl_$(PNR_CFG).f)
PNR_LIBS = $(shell $(PNR_FLOW) print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
PNR_FLAT = $(PNR_GATE)/dvl_top_flat.v
ASAP7_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
ASAP7_COMB_MODELS = $(foreach name,AO INVBUF OA SIMPLE,$(ASAP7_CELLS)/asap7sc7p5t_$(name)_RVT_TT_201020.v)
ICARUS ?= iverilog
VVP ?= vvp

# the gate-level model runs one short test, so its c++ is compiled without optimisation
PNR_GATE_TB_FLAGS ?= --MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: pnr pnr-units pnr-unit pnr-flow pnr-flow-synth pnr-check pnr-sizes pnr-netlist pnr-gate-reset \
	pnr-gate-flat pnr-gate-test pnr-budgets pnr-measure pnr-recheck

pnr:
	$(MAKE) --no-print-directory pnr-units
	$(MAKE) --no-print-directory pnr-gate-reset
	$(MAKE) --no-print-directory pnr-gate-test
	@cat $(PNR_GATE)/reset.txt
	@grep -h "^TEST PASSED" $(PNR_GATE)/test.log

# one layout at a time, and a failed unit fails the target once every unit has run
pnr-units:
	@failed=""; \
	for unit in $(PNR_UNITS); do \
		$(MAKE) --no-print-directory pnr-unit PNR_UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	for unit in $(PNR_UNITS); do \
		echo "== $$unit"; cat $(PNR_DIR)/$(PNR_CFG)_$$unit/report.txt 2>/dev/null || echo "no report"; \
	done; \
	test -z "$$failed" || { echo "pnr: failed:$$failed"; exit 1; }

pnr-unit:
	$(MAKE) --no-print-directory pnr-flow
	$(MAKE) --no-print-directory pnr-check

pnr-flow:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -f $(FLOW_HOME)/Makefile || { echo "pnr: no flow in $(FLOW_HOME)"; exit 1; }
	@mkdir -p $(PNR_WORK)
	@if [ -f $(PNR_RESULTS)/1_2_yosys.sdc ] && [ syn/pnr/budgets.tcl -nt $(PNR_RESULTS)/1_2_yosys.sdc ]; then \
		echo "pnr: the budgets changed after $(PNR_UNIT) was synthesized, and the flow does not track them;" \
			"remove $(PNR_WORK)"; exit 1; fi
	@echo "pnr: $(PNR_UNIT), flow log in $(PNR_WORK)/flow.log"
	$(PNR_FLOW) > $(PNR_WORK)/flow.log 2>&1 || { tail -30 $(PNR_WORK)/flow.log; echo "pnr: flow failed"; exit 1; }

pnr-check:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -f $(PNR_RESULTS)/6_final.odb || { echo "pnr: no routed design in $(PNR_RESULTS)"; exit 1; }
	rm -f $(PNR_WORK)/check.txt
	PNR_CHECK_OUT=$(PNR_WORK)/check.txt PNR_CHECK_ODB=6_final.odb PNR_CHECK_SDC=6_final.sdc \
		$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr/check.tcl RUN_LOG_NAME_STEM=7_check > $(PNR_WORK)/check.log 2>&1
	$(PYTHON) syn/pnr/report.py --work $(PNR_WORK) --design dvl_$(PNR_CFG)_$(PNR_UNIT) \
		--check $(PNR_WORK)/check.txt --out $(PNR_WORK)/report.txt

# the routed unit timed again with the constraints and budgets as they stand now
pnr-recheck:
	@test -f $(PNR_RESULTS)/6_final.odb || { echo "pnr: no routed design in $(PNR_RESULTS)"; exit 1; }
	cp syn/pnr/constraints.sdc $(PNR_RESULTS)/current.sdc
	rm -f $(PNR_WORK)/check_current.txt
	PNR_CHECK_OUT=$(PNR_WORK)/check_current.txt PNR_CHECK_ODB=6_final.odb PNR_CHECK_SDC=current.sdc \
		$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr/check.tcl RUN_LOG_NAME_STEM=7_check_current \
		> $(PNR_WORK)/check_current.log 2>&1
	@cat $(PNR_WORK)/check_current.txt
	@test "$$(grep -c 'worst slack: [-0-9]' $(PNR_WORK)/check_current.txt)" = 4 || { echo "pnr: slack not reported"; exit 1; }
	@! grep -q "slack: -" $(PNR_WORK)/check_current.txt || { echo "pnr: negative slack"; exit 1; }

# port budgets of the unit layouts from the delays of the synthesized units; rewrites
# syn/pnr/budgets.tcl, which is committed
pnr-budgets:
	@for unit in $(PNR_UNITS); do \
		$(MAKE) --no-print-directory pnr-measure PNR_UNIT=$$unit || exit 1; \
	done
	$(PYTHON) syn/pnr/budgets.py --rtl $(RTL) --measure $(PNR_DIR)/measure_$(PNR_CFG) --config $(PNR_CFG) \
		$(if $(strip $(PNR_BUDGET_KEEP)),--keep syn/pnr/budgets.tcl --keep-units $(PNR_BUDGET_KEEP)) \
		--out syn/pnr/budgets.tcl

# the flow's yosys netlist alone, because its later steps read the budgets being made
pnr-measure:
	@mkdir -p $(PNR_WORK) $(PNR_DIR)/measure_$(PNR_CFG)
	$(PNR_FLOW) $(PNR_RESULTS)/1_2_yosys.v > $(PNR_WORK)/synth.log 2>&1 \
		|| { tail -30 $(PNR_WORK)/synth.log; echo "pnr: synthesis failed"; exit 1; }
	LIBS="$(PNR_LIBS)" NET=$(PNR_RESULTS)/1_2_yosys.v TOP=dvl_$(PNR_UNIT) \
		OUT=$(PNR_DIR)/measure_$(PNR_CFG)/m_$(PNR_UNIT).txt \
		$(STA) -no_init -exit syn/pnr/measure.tcl > $(PNR_DIR)/measure_$(PNR_CFG)/$(PNR_UNIT).log 2>&1
	@test -s $(PNR_DIR)/measure_$(PNR_CFG)/m_$(PNR_UNIT).txt || { echo "pnr: no port delays for $(PNR_UNIT)"; exit 1; }

# generic gate counts of every module of the build, to decide what fits a layout here
pnr-sizes:
	@mkdir -p $(PNR_DIR)
	PNR_FILELIST=$(RTL)/dvl_$(PNR_CFG).f PNR_SIZES=$(PNR_DIR)/sizes_$(PNR_CFG).txt \
		$(YOSYS) -q -l $(PNR_DIR)/sizes_$(PNR_CFG).log -c syn/pnr/sizes.tcl > /dev/null
	@sed -n '/design hierarchy/,$$p' $(PNR_DIR)/sizes_$(PNR_CFG).txt

# the whole top of the same build, synthesized by the flow, for the gate-level checks
pnr-netlist:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	$(MAKE) --no-print-directory pnr-flow-synth PNR_UNIT=top
	@mkdir -p $(PNR_GATE)
	$(PYTHON) syn/pnr/gate_wrap.py --rtl-top $(RTL)/dvl_top.v --netlist $(PNR_NETLIST) --out $(PNR_GATE)/dvl_top_gate.v

pnr-flow-synth:
	@mkdir -p $(PNR_WORK)
	$(PNR_FLOW) synth > $(PNR_WORK)/synth.log 2>&1 || { tail -30 $(PNR_WORK)/synth.log; echo "pnr: synthesis failed"; exit 1; }

# the synthesized top, from unknown flop states, must leave reset with every control output known
pnr-gate-reset: pnr-netlist
	$(ICARUS) -g2012 -o $(PNR_GATE)/reset.vvp -I$(RTL) -s dvl_gate_reset_tb \
		$(PNR_PARAMS:%=-Pdvl_gate_reset_tb.%) $(ASAP7_COMB_MODELS) \
		$(ASAP7_CELLS)/asap7sc7p5t_SEQ_RVT_TT_220101.v $(ASAP7_CELLS)/empty.v \
		$(PNR_GATE)/dvl_top_gate.v dv/gate/dvl_gate_reset_tb.v > $(PNR_GATE)/reset_build.log 2>&1 \
		|| { tail -20 $(PNR_GATE)/reset_build.log; exit 1; }
	@! grep -n "warning: Port" $(PNR_GATE)/reset_build.log || { echo "pnr: port widths differ from the netlist"; exit 1; }
	$(VVP) -n $(PNR_GATE)/reset.vvp > $(PNR_GATE)/reset.txt
	@grep -q "^GATE RESET PASSED" $(PNR_GATE)/reset.txt || { cat $(PNR_GATE)/reset.txt; exit 1; }

# the same netlist with every cell flattened into the gates and flops of its liberty function,
# because verilator cannot read the platform's udp flops and stalls in its front end on the cell models
pnr-gate-flat: pnr-netlist
	@test -n "$(PNR_LIBS)" || { echo "pnr: the flow names no liberty files"; exit 1; }
	PNR_GATE_LIBS="$(PNR_LIBS)" PNR_GATE_NETLIST=$(PNR_NETLIST) PNR_GATE_OUT=$(PNR_GATE)/flat.v \
		PNR_GATE_STAT=$(PNR_GATE)/flat_stat.txt $(YOSYS) -q -l $(PNR_GATE)/flat.log -c syn/pnr/gate_flat.tcl \
		> /dev/null 2>&1 || { tail -20 $(PNR_GATE)/flat.log; echo "pnr: flattening failed"; exit 1; }
	$(PYTHON) syn/pnr/gate_wrap.py --rtl-top $(RTL)/dvl_top.v --netlist $(PNR_GATE)/flat.v --out $(PNR_FLAT)

# one top-level test on the flattened netlist, with the port checker only, because the bound
# checkers of the units need the rtl hierarchy
pnr-gate-test: pnr-gate-flat
	@mkdir -p $(PNR_GATE)/tb
	sed -e '/checkers\//{/dvl_port_checker/!d}' -e 's|^+incdir+|+incdir+$(CURDIR)/dv/|' -e '/^[^+]/s|^|$(CURDIR)/dv/|' \
		dv/tb.f > $(PNR_GATE)/tb.f
	$(VERILATOR_TB) -Wno-lint -Wno-style $(PNR_PARAMS:%=-G%) $(PNR_GATE_TB_FLAGS) $(PNR_FLAT) -F $(PNR_GATE)/tb.f \
		--Mdir $(PNR_GATE)/tb > $(PNR_GATE)/tb_build.log 2>&1 || { tail -20 $(PNR_GATE)/tb_build.log; exit 1; }
	$(PNR_GATE)/tb/Vdvl_tb_top +TEST=$(PNR_TEST) +SEED=$(PNR_SEED) +seed=$(PNR_SEED) +verilator+seed+$(PNR_SEED) \
		+verilator+rand+reset+2 $(PNR_ARGS) > $(PNR_GATE)/test.log 2>&1 || { tail -20 $(PNR_GATE)/test.log; exit 1; }
	@grep -q "^TEST PASSED" $(PNR_GATE)/test.log || { tail -20 $(PNR_GATE)/test.log; exit 1; }

clean:
	rm -rf $(BUILD)

print-%:
	@echo $($*)
