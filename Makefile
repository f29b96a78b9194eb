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
FORMAL_TIMEOUT ?= 600
FORMAL_JOBS ?= 4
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
	$(PYTHON) scripts/mutants.py prove --table dv/mutants/mutants.tsv --build $(BUILD)/mutant-proofs --jobs $(JOBS)

# proofs of dv/formal at small sizes
.PHONY: formal

formal:
	$(PYTHON) dv/formal/run.py --build $(BUILD)/formal --jobs $(FORMAL_JOBS) --timeout $(FORMAL_TIMEOUT)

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
	@echo "synth: report in $(SYNTH_DIR)/report.txt"

clean:
	rm -rf $(BUILD)

print-%:
	@echo $($*)
