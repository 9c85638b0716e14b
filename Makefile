# Amphora-CDE build targets. Every target fails when a tool is missing or reports a problem.
#   make lint   Verilator -Wall and slang on both configurations, Verible format check
#   make elab   Yosys (read_slang) elaboration of both configurations: no latch but the
#               clock-gate cell's (the only latch driving a net named en_latch), no
#               combinational loop, no undriven or multiply driven net
#   make test   self-checking model, unit and top-level tests (pytest over cocotb/Verilator)
#   make ci     lint, elab, test and formal
#   make formal SymbiYosys proofs of dv/formal, one line per proof
#   make mutants the deliberate test bugs of dv/mutants/mutants.csv, each on a copy of the tree
#   make synth  ASAP7 synthesis and slow-corner timing of the server configuration (not in ci)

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

.PHONY: all ci lint lint-verilator lint-slang lint-format elab test clean synth formal mutants

all: ci

ci: lint elab test formal

lint: lint-verilator lint-slang lint-format

lint-verilator:
	@for cfg in $(CONFIGS); do \
	  echo "== verilator lint ($$cfg)"; \
	  verilator --lint-only -Wall --top-module $(TOP) $(VLT_FILES) -f $(TOP_F) \
	    $$( [ $$cfg = bringup ] && echo "-f $(BRINGUP_F)" ); \
	done

lint-slang:
	@for cfg in $(CONFIGS); do \
	  echo "== slang ($$cfg)"; \
	  slang --top $(TOP) -f $(TOP_F) $$( [ $$cfg = bringup ] && echo "-f $(BRINGUP_F)" ) \
	    --error-limit 50; \
	done

lint-format:
	@echo "== verible format check"
	@fail=0; for f in $(SV_SOURCES); do \
	  if ! verible-verilog-format --flagfile=lint/verible.flags --verify $$f >/dev/null 2>&1; \
	  then echo "not formatted: $$f"; fail=1; fi; \
	done; exit $$fail

# Yosys imports undriven variables as driven by 'x, so its check pass cannot see them: slang, the
# front end Yosys uses, reports never-driven nets and never-assigned variables as errors first.
elab:
	@mkdir -p $(BUILD)/elab
	@for cfg in $(CONFIGS); do \
	  echo "== slang undriven check ($$cfg)"; \
	  slang --top $(TOP) -f $(TOP_F) $$( [ $$cfg = bringup ] && echo "-f $(BRINGUP_F)" ) -q \
	    -Wundriven-net -Wunassigned-variable -Werror=undriven-net \
	    -Werror=unassigned-variable; \
	  echo "== yosys elab ($$cfg)"; \
	  yosys -q -l $(BUILD)/elab/$$cfg.log -p "read_slang --top $(TOP) -f $(TOP_F) \
	    $$( [ $$cfg = bringup ] && echo "-f $(BRINGUP_F)" ); \
	    hierarchy -check -top $(TOP); proc; \
	    select -assert-none t:\$$dlatch t:\$$dlatchsr t:\$$adlatch %u %u \
	      w:*.en_latch %ci1 t:\$$dlatch %i %d; \
	    flatten; opt_clean; check -assert" \
	  || { echo "elab failed ($$cfg): see $(BUILD)/elab/$$cfg.log"; exit 1; }; \
	done

# One worker per CPU (PYTEST_JOBS, from nproc, so a smaller machine runs fewer at once). Each
# worker takes one test at a time from the ordered list (conftest.py: the longest first), so
# no worker is handed a batch of long tests at the start.
test:
	python3 -m pytest -n $(PYTEST_JOBS) --dist load --maxschedchunk 1 -q -rfE --durations=40 dv

synth:
	syn/run_synth.sh $(BUILD)/synth

# Every proof of dv/formal in parallel, one worker per CPU; fails on a proof that is not proved
# (failed, undecided, timed out, not run) or a missing tool.
formal:
	python3 dv/formal/run_formal.py $(BUILD)/formal

# Each row of dv/mutants/mutants.csv applied to a copy of the tree under build/mutants/ and run
# against its test, PYTEST_JOBS at once; fails unless every mutant is killed or waived.
mutants:
	PYTEST_JOBS=$(PYTEST_JOBS) python3 dv/mutants/run_mutants.py

clean:
	rm -rf $(BUILD)
