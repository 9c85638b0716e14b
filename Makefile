# Amphora-CDE build targets. Every target fails when a tool is missing or reports a problem.
#   make lint   Verilator -Wall and slang on both configurations, Verible format check
#   make elab   Yosys (read_slang) elaboration of both configurations: no latch but the
#               clock-gate cell's (the only latch driving a net named en_latch), no
#               combinational loop, no undriven or multiply driven net
#   make test   self-checking model, unit and top-level tests (pytest over cocotb/Verilator)
#   make ci     lint, elab, test and formal, side by side (CI_JOBS make jobs, default nproc)
#   make formal SymbiYosys proofs of dv/formal, one line per proof
#   make coverage  the tests of make test on coverage builds (Verilator line, branch and user
#               coverage), merged and checked by dv/coverage/cov_report.py; COV_TESTS=reuse
#               reports the data of a preceding AMP_COVERAGE=1 make test instead
#   make mutants the deliberate test bugs of dv/mutants/mutants.csv, each on a copy of the tree
#   make synth  ASAP7 synthesis and slow-corner timing of the server configuration (not in ci)
#   make soak   the random top-level soak on SOAK_SEEDS with SOAK_ROUNDS rounds each, both
#               configurations (not in ci; make test runs its one short seed)
#   make pnr    ASAP7 layout of the bring-up configuration unit by unit, slow and fast corners,
#               failing on an unrouted net, a DRC violation or a negative slack (not in ci;
#               PNR_UNITS="csr qm" selects units, default every unit)

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

TOP        := amp_top
TOP_F      := rtl/top/amp_top.f
BRINGUP_F  := rtl/top/amp_bringup.f
BUILD      := build
CONFIGS    := server bringup

SV_SOURCES := $(shell find rtl dv/sva -name '*.sv' 2>/dev/null | sort)
VLT_FILES  := $(sort $(wildcard lint/*.vlt))
PYTEST_JOBS ?= $(shell nproc)

export TMPDIR ?= /tmp

.PHONY: all ci lint lint-verilator lint-slang lint-format elab test clean synth formal soak pnr \
  mutants

all: ci

# The CI targets run side by side (one make job each, the per-configuration lint and elab runs
# apart), each target's output printed whole when it ends; the tests take most of the wall time.
CI_JOBS ?= $(shell nproc)
ci:
	$(MAKE) --no-print-directory -j $(CI_JOBS) --output-sync=target lint elab test formal

lint: lint-verilator lint-slang lint-format

cfg_args = $(if $(filter bringup,$(1)),-f $(BRINGUP_F))

lint-verilator: $(addprefix lint-verilator-,$(CONFIGS))
$(addprefix lint-verilator-,$(CONFIGS)): lint-verilator-%:
	@echo "== verilator lint ($*)"
	@verilator --lint-only -Wall --top-module $(TOP) $(VLT_FILES) -f $(TOP_F) $(call cfg_args,$*)

lint-slang: $(addprefix lint-slang-,$(CONFIGS))
$(addprefix lint-slang-,$(CONFIGS)): lint-slang-%:
	@echo "== slang ($*)"
	@slang --top $(TOP) -f $(TOP_F) $(call cfg_args,$*) --error-limit 50

lint-format:
	@echo "== verible format check"
	@fail=0; for f in $(SV_SOURCES); do \
	  if ! verible-verilog-format --flagfile=lint/verible.flags --verify $$f >/dev/null 2>&1; \
	  then echo "not formatted: $$f"; fail=1; fi; \
	done; exit $$fail

# Yosys imports undriven variables as driven by 'x, so its check pass cannot see them: slang, the
# front end Yosys uses, reports never-driven nets and never-assigned variables as errors first.
elab: $(addprefix elab-,$(CONFIGS))
$(addprefix elab-,$(CONFIGS)): elab-%:
	@mkdir -p $(BUILD)/elab
	@echo "== slang undriven check ($*)"
	@slang --top $(TOP) -f $(TOP_F) $(call cfg_args,$*) -q \
	  -Wundriven-net -Wunassigned-variable -Werror=undriven-net -Werror=unassigned-variable
	@echo "== yosys elab ($*)"
	@yosys -q -l $(BUILD)/elab/$*.log -p "read_slang --top $(TOP) -f $(TOP_F) \
	  $(call cfg_args,$*); \
	  hierarchy -check -top $(TOP); proc; \
	  select -assert-none t:\$$dlatch t:\$$dlatchsr t:\$$adlatch %u %u \
	    w:*.en_latch %ci1 t:\$$dlatch %i %d; \
	  flatten; opt_clean; check -assert" \
	  || { echo "elab failed ($*): see $(BUILD)/elab/$*.log"; exit 1; }

# One worker per CPU (PYTEST_JOBS, from nproc, so a smaller machine runs fewer at once). Each
# worker takes one test at a time from the ordered list (conftest.py: the longest first), so
# no worker is handed a batch of long tests at the start.
test:
	python3 -m pytest -n $(PYTEST_JOBS) --dist load --maxschedchunk 1 -q -rfE --durations=40 dv

# Each seed is one pytest run of tb_soak on both configurations; a failing seed fails the target
# after all seeds have run, and the failing seeds are listed.
SOAK_SEEDS  ?= 1 2 3 4 5 6 7 8
SOAK_ROUNDS ?= 12
soak:
	@failed=""; for s in $(SOAK_SEEDS); do \
	  AMP_SOAK_SEED=$$s AMP_SOAK_ROUNDS=$(SOAK_ROUNDS) python3 -m pytest -n 2 -q -rfE \
	    -p no:cacheprovider dv/tests/top/test_top.py -k tb_soak || failed="$$failed $$s"; \
	done; \
	if [ -n "$$failed" ]; then echo "soak failed on seeds:$$failed"; exit 1; fi

# The test list of make test on coverage builds (models and data files in COV_BUILD, see
# dv/coverage/coverage_opt.py), then the merged report: at least 90 % of the lines and branches
# of rtl/ and every cover point hit. COV_TESTS=run (default) clears the data and runs the list
# itself; a failed test fails the target after the report is printed. COV_TESTS=reuse only
# reports the data that the instrumented test run left (AMP_COVERAGE=1 make test, the same
# COV_BUILD), so that CI runs the tests once; the report fails on a test of the list without
# data, on data of no test of the list or older than its model, and leaves out the data of a
# test that did not pass.
COV_BUILD ?= $(or $(AMP_COV_BUILD),$(BUILD)/coverage)
COV_TESTS ?= run
export AMP_COV_BUILD := $(COV_BUILD)

.PHONY: coverage $(foreach c,$(CONFIGS),elab-$(c) lint-verilator-$(c) lint-slang-$(c))
coverage:
	@case "$(COV_TESTS)" in run|reuse) ;; \
	  *) echo "COV_TESTS=$(COV_TESTS): expected run or reuse"; exit 1 ;; esac
	@st=0; if [ "$(COV_TESTS)" = run ]; then \
	  rm -rf $(COV_BUILD)/data $(COV_BUILD)/merged.dat; \
	  AMP_COVERAGE=1 AMP_COV_BUILD=$(COV_BUILD) python3 -m pytest -n $(PYTEST_JOBS) \
	    --dist load --maxschedchunk 1 -q -rfE --durations=40 dv || st=$$?; \
	fi; \
	python3 dv/coverage/cov_report.py $(COV_BUILD) || st=1; \
	[ $$st -eq 0 ] || echo "make coverage failed (tests exit status or report)"; exit $$st

synth:
	syn/run_synth.sh $(BUILD)/synth

PNR_UNITS ?=
pnr:
	syn/pnr_run.sh $(BUILD)/pnr $(PNR_UNITS)

# Every proof of dv/formal in parallel, one worker per CPU; fails on a proof that is not proved
# (failed, undecided, timed out, not run) or a missing tool.
formal:
	python3 dv/formal/run_formal.py $(BUILD)/formal

# Each row of dv/mutants/mutants.csv applied to a copy of the tree under build/mutants/ and run
# against its test, PYTEST_JOBS at once (the rows of one bench and configuration in one copy,
# each selected at run time, so one simulator build per bench); fails unless every mutant is
# killed or waived. MUTANT_ARGS=--check only checks that every row's old text is on its line.
MUTANT_ARGS ?=
mutants:
	PYTEST_JOBS=$(PYTEST_JOBS) python3 dv/mutants/run_mutants.py $(MUTANT_ARGS)

clean:
	rm -rf $(BUILD)
