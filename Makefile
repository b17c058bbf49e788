# Foligno-RX build and check targets

PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILD := build
export TMPDIR := /tmp

LEAN_PARAMS := -GFADE_EN=0 -GMAXSTAR_EN=0
YOSYS_LEAN := -G FADE_EN=0 -G MAXSTAR_EN=0

.PHONY: all ci lint lint-default lint-lean elab elab-default elab-lean test coverage model-test clean \
	link link-fixed link-sync link-sync-paired link-fade link-acq link-acq-early link-acq-paired link-acq-behind link-level link-budget link-track-paired

all: ci

ci: lint elab ram-report formal
	$(MAKE) --no-print-directory -j2 test synth-lean
	$(MAKE) --no-print-directory mutants
	$(MAKE) --no-print-directory coverage

lint: lint-default lint-lean

lint-default:
	@echo "lint: verilator -Wall, default build"
	verilator --lint-only -Wall syn/lint_waivers.vlt -f rtl/fol.f --top-module fol_top
	@echo "lint: slang, default build"
	slang --quiet -f rtl/fol.f --top fol_top

lint-lean:
	@echo "lint: verilator -Wall, lean build"
	verilator --lint-only -Wall syn/lint_waivers.vlt -f rtl/fol_lean.f --top-module fol_top $(LEAN_PARAMS)
	@echo "lint: slang, lean build"
	slang --quiet -f rtl/fol_lean.f --top fol_top $(LEAN_PARAMS)

elab: elab-default elab-lean

elab-default:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys, default build"
	yosys -q -l $(BUILD)/elab/default.log -p "read_slang -f rtl/fol.f --top fol_top; \
	  hierarchy -check -top fol_top; proc; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"

elab-lean:
	@mkdir -p $(BUILD)/elab
	@echo "elab: yosys, lean build"
	yosys -q -l $(BUILD)/elab/lean.log -p "read_slang -f rtl/fol_lean.f --top fol_top $(YOSYS_LEAN); \
	  hierarchy -check -top fol_top; proc; check -assert; \
	  select -assert-none t:\$$dlatch t:\$$adlatch t:\$$dlatchsr t:\$$sr"

.PHONY: ram-report synth synth-lean synth-yosys synth-unit mutants pins

# Generic Yosys synthesis of the lean build, run in CI beside the tests
synth-lean:
	bash syn/yosys_synth.sh lean

synth-yosys:
	bash syn/yosys_synth.sh default
	bash syn/yosys_synth.sh lean

# ASAP7 synthesis of one unit as its own top, for area by unit
UNIT ?=
UNIT_BUILD ?= default

synth-unit:
	@test -n "$(UNIT)" || { echo "synth-unit: FAIL, name the unit with UNIT=<module>"; exit 1; }
	bash syn/synth_unit.sh $(UNIT) $(UNIT_BUILD)

# Input and output bits of every unit as its own top
pins:
	FOL_PINS_OUT=$(BUILD)/pins bash syn/unit_pins.sh

ram-report:
	@mkdir -p $(BUILD)/synth
	$(PYTHON) syn/ram_report.py --out $(BUILD)/synth/ram_report.txt

synth: ram-report
	bash syn/synth.sh

# Layout of one unit on the stock flow, outside CI
.PHONY: pnr

UNIT ?=
PNR_CORES ?= 4
PNR_WORK = $(abspath $(BUILD)/pnr/$(UNIT))
PNR_FLOW = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/pnr_config.mk) FOL_SRC=$(CURDIR) FOL_UNIT=$(UNIT) \
	NUM_CORES=$(PNR_CORES) WORK_HOME=$(PNR_WORK)

pnr:
	@test -n "$(UNIT)" || { echo "pnr: FAIL, name the unit with UNIT=<module>"; exit 1; }
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FAIL, FLOW_HOME does not point to ORFS"; exit 1; }
	@rm -rf $(PNR_WORK) && mkdir -p $(PNR_WORK)
	@echo "pnr: $(UNIT), synthesis to final report (build/pnr/$(UNIT)/flow.log)"
	@TERM=xterm $(PNR_FLOW) finish > $(PNR_WORK)/flow.log 2>&1 || \
	  { tail -n 20 $(PNR_WORK)/flow.log; echo "pnr: $(UNIT) FAIL, flow stopped"; exit 1; }
	@echo "pnr: $(UNIT), sign-off figures (build/pnr/$(UNIT)/check.log)"
	@$(PNR_FLOW) run RUN_SCRIPT=$(abspath syn/pnr_check.tcl) RUN_LOG_NAME_STEM=pnr_check \
	  > $(PNR_WORK)/check.log 2>&1 || true
	@grep "^pnr: " $(PNR_WORK)/check.log || true
	@grep -q "^pnr: $(UNIT) PASS" $(PNR_WORK)/check.log

# Reset of the laid-out netlist from X in Icarus
.PHONY: pnr-gate

pnr-gate:
	@test -n "$(UNIT)" || { echo "gate: FAIL, name the unit with UNIT=<module>"; exit 1; }
	$(PYTHON) dv/gate/run_gate.py --unit $(UNIT) --build $(BUILD)/gate

# Every simulation of the suite writes its coverage counts here
COVERAGE_DATA := $(BUILD)/coverage/data

# Send the tests to the workers one at a time. By default pytest-xdist gives
# each worker a first batch of a quarter of its share in collection order, so
# one worker got all of the longest tests, which dv/conftest.py puts first.
test:
	rm -rf $(COVERAGE_DATA)
	FOL_COVERAGE_DIR=$(abspath $(COVERAGE_DATA)) \
	  $(PYTHON) -m pytest -n $(JOBS) --dist load --maxschedchunk 1 -q -rA --durations=25 dv

# Merge the counts of the last make test and check them against their targets
coverage:
	$(PYTHON) dv/coverage/report.py --data $(COVERAGE_DATA) --out $(BUILD)/coverage

# Every row of the mutant table: its own test, its proof or its waiver
mutants:
	$(PYTHON) dv/mutants/mutants.py run --jobs $(JOBS) --python $(abspath $(PYTHON))

# Staged campaign that finds each row's killing test, outside CI;
# MUTANT_ARGS=--resume goes on after a stop
MUTANT_ARGS ?=

.PHONY: mutants-all

mutants-all:
	@status=0; \
	$(PYTHON) dv/mutants/mutants.py campaign --top --record --remove --jobs $(JOBS) --python $(abspath $(PYTHON)) $(MUTANT_ARGS) || status=1; \
	$(PYTHON) dv/mutants/equiv/equiv.py --all || status=1; \
	exit $$status

# Load tests at the real sample rate, outside CI
.PHONY: load load-mixed

load:
	$(PYTHON) dv/load/run.py full --workers $(JOBS)

load-mixed:
	@status=0; \
	for case in mixed mixed_guard; do \
	  $(PYTHON) dv/load/run.py $$case --workers $(JOBS) || status=1; \
	done; \
	exit $$status

# SymbiYosys proofs of the correctness properties
.PHONY: formal formal-full

formal:
	$(PYTHON) dv/formal/run_formal.py --build $(BUILD)/formal --jobs $(JOBS)

# Long proofs of the metric range, outside CI
formal-full:
	$(PYTHON) dv/formal/run_formal.py --full --timeout 3600 --build $(BUILD)/formal-full --jobs $(JOBS)

clean:
	rm -rf $(BUILD)

# Link measurements on the model, outside CI
LINK_ARGS ?=

link:
	@status=0; \
	for target in link-fixed link-sync link-sync-paired link-fade link-acq link-level; do \
	  $(MAKE) --no-print-directory $$target || status=1; \
	done; \
	exit $$status

link-fixed:
	$(PYTHON) dv/link/fixed_loss.py --jobs $(JOBS) $(LINK_ARGS)

link-sync:
	$(PYTHON) dv/link/sync_loss.py --jobs $(JOBS) $(LINK_ARGS)

link-sync-paired:
	$(PYTHON) dv/link/sync_paired.py --jobs $(JOBS) $(SYNC_ARGS)

link-budget:
	$(PYTHON) dv/link/budget.py

# Pilot-anchored loops on a copy of the model, paired with the present loops
TRACK_ARGS ?=

link-track-paired:
	$(PYTHON) dv/link/track.py --jobs $(JOBS) $(TRACK_ARGS)

link-fade:
	$(PYTHON) dv/link/fade.py --jobs $(JOBS) $(LINK_ARGS)

link-acq:
	@status=0; \
	for target in link-acq-early link-acq-paired link-acq-behind; do \
	  $(MAKE) --no-print-directory $$target || status=1; \
	done; \
	exit $$status

link-acq-early:
	$(PYTHON) dv/link/acq_early.py --jobs $(JOBS) $(ACQ_ARGS)

link-acq-paired:
	$(PYTHON) dv/link/acq_paired.py --jobs $(JOBS) $(ACQ_ARGS)

link-acq-behind:
	$(PYTHON) dv/link/acq_behind.py --jobs $(JOBS) $(ACQ_ARGS)

# Received share per input amplitude, same bursts at every amplitude
LEVEL_ARGS ?=

link-level:
	$(PYTHON) dv/link/level.py --jobs $(JOBS) $(LEVEL_ARGS)

