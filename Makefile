# Chimbote-DAQ checks and builds

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c

TOP ?= cbd_top
BUILDS ?= large small
BUILD_DIR ?= build
NPROC ?= $(shell nproc)
PYTHON ?= python3
VERILATOR ?= verilator
YOSYS ?= yosys
SBY ?= sby
RUMUR ?= rumur
CC ?= cc
LINT_WAIVERS ?= rtl/lint_waivers.vlt
FORMAL_DIR ?= formal
FORMAL_JOBS ?= 4
# Proofs share the machine with the coverage run in CI, so a task gets an hour of wall time
FORMAL_TIMEOUT ?= 3600
MODEL_DIR ?= dv/murphi
TEST_ARGS ?=
MUTANT_ARGS ?=

export TMPDIR := /tmp

LINT_TARGETS := $(BUILDS:%=lint-%)
ELAB_TARGETS := $(BUILDS:%=elab-%)

.PHONY: all lint test elab coverage formal model mutants full-frames synth pnr pnr-check gate clean
.PHONY: top-present
.PHONY: $(LINT_TARGETS) $(ELAB_TARGETS)

all: lint test elab

top-present:
	@test -f rtl/$(TOP).sv || { echo "FAIL rtl/$(TOP).sv does not exist yet, nothing to check"; exit 1; }

# Verilator and slang on every shipped build
lint: $(LINT_TARGETS)

$(LINT_TARGETS): lint-%: top-present
	$(VERILATOR) --lint-only -Wall $(LINT_WAIVERS) --top-module $(TOP) -f rtl/cbd_$*.f
	$(YOSYS) -q -p "read_slang -f rtl/cbd_$*.f --top $(TOP) -Werror"

test:
	$(PYTHON) dv/run_tests.py -j $(NPROC) $(TEST_ARGS)

# Line and branch coverage of every test, per build. Failing tests are counted by make test, so
# the coverage run goes on past them.
coverage:
	@rm -rf $(BUILD_DIR)/coverage/data $(BUILD_DIR)/coverage/results.tsv
	@mkdir -p $(BUILD_DIR)/coverage
	@echo "coverage run of every test, log in $(BUILD_DIR)/coverage/tests.log"
	@$(PYTHON) dv/run_tests.py -j $(NPROC) --coverage $(BUILD_DIR)/coverage/data $(TEST_ARGS) \
	  --results $(BUILD_DIR)/coverage/results.tsv > $(BUILD_DIR)/coverage/tests.log || true
	@tail -n 1 $(BUILD_DIR)/coverage/tests.log
	$(PYTHON) dv/coverage/report.py --data $(BUILD_DIR)/coverage/data \
	  --logs $(BUILD_DIR)/coverage/test --out $(BUILD_DIR)/coverage

# Latches, loops, undriven and multiply driven nets
elab: $(ELAB_TARGETS)

$(ELAB_TARGETS): elab-%: top-present
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab $*, log in $(BUILD_DIR)/elab/$*.log"
	@$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log \
	    -p "read_slang -f rtl/cbd_$*.f --top $(TOP); hierarchy -check -top $(TOP); script syn/elab.ys" \
	  || { echo "FAIL elab $*"; exit 1; }

# Proofs run from the repository root, every task in its own folder, and anything but a pass fails
formal:
	@proofs=$$(ls $(FORMAL_DIR)/*/*.sby 2>/dev/null) || { echo "FAIL no proofs in $(FORMAL_DIR)"; exit 1; }; \
	runs=(); began=$$(date +%s); \
	for proof in $$proofs; do \
	  name=$$(basename $$proof .sby); \
	  tasks=$$($(SBY) --dumptasks $$proof) || { echo "FAIL $$name cannot be read"; exit 1; }; \
	  mkdir -p $(BUILD_DIR)/formal/$$name; \
	  if [ -z "$$tasks" ]; then runs+=("$$proof $$name -"); fi; \
	  for task in $$tasks; do runs+=("$$proof $$name/$$task $$task"); done; \
	done; \
	for run in "$${runs[@]}"; do \
	  read -r proof label task <<< "$$run"; \
	  dir=$(BUILD_DIR)/formal/$$label; \
	  while [ $$(jobs -rp | wc -l) -ge $(FORMAL_JOBS) ]; do wait -n || true; done; \
	  ( rc=0; timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $$dir $$proof $${task/#-/} > $$dir.log 2>&1 || rc=$$?; \
	    echo $$rc > $$dir.rc ) & \
	done; \
	wait || true; \
	failed=0; \
	for run in "$${runs[@]}"; do \
	  read -r proof label task <<< "$$run"; \
	  dir=$(BUILD_DIR)/formal/$$label; \
	  read -r result _ 2>/dev/null < $$dir/status || result=ERROR; \
	  seconds=$$(sed -n 's/.*summary: Elapsed clock time.*(\([0-9]*\)).*/\1/p' $$dir.log | tail -n 1); \
	  cpu=$$(sed -n 's/.*summary: Elapsed process time.*(\([0-9]*\)).*/\1/p' $$dir.log | tail -n 1); \
	  [ "$$(cat $$dir.rc)" != 124 ] || result=TIMEOUT; \
	  mode=$$(awk '$$1 == "mode" { print $$2 }' $$dir/config.sby 2>/dev/null); \
	  depth=$$(awk '$$1 == "depth" { print $$2 }' $$dir/config.sby 2>/dev/null); \
	  [ "$$mode" != prove ] || [ "$$result" != PASS ] || depth=unbounded; \
	  echo "$$result $$label: $${mode:-?} depth $${depth:-20}, $${seconds:-?} s wall, $${cpu:-?} s cpu, log in $$dir.log"; \
	  [ "$$result" = PASS ] || failed=$$((failed + 1)); \
	done; \
	echo "$${#runs[@]} proofs in $$(( $$(date +%s) - began )) s wall with $(FORMAL_JOBS) jobs"; \
	[ $$failed = 0 ] || { echo "FAIL $$failed of $${#runs[@]} proofs"; exit 1; }

# Murphi models, outside CI
model:
	@command -v $(RUMUR) >/dev/null || { echo "FAIL $(RUMUR) not found (Debian package rumur)"; exit 1; }
	model/run.sh

# Frames of 1 ms at 8 Mcps on every link of the large build, outside CI
full-frames:
	$(PYTHON) dv/model/run_top.py full_frames_large

mutants:
	$(PYTHON) dv/mutants/run.py $(MUTANT_ARGS)

# Slow-corner timing after synthesis on ASAP7, run by run (name:top:build), outside CI
SYNTH_RUNS ?= ingress:cbd_link_ingress:large merge:cbd_merge:large sorter:cbd_sorter:large \
  acct:cbd_acct:large frame_stats:cbd_frame_stats:large decay:cbd_decay:large dma:cbd_dma:large \
  ctrl:cbd_ctrl:large top_small:cbd_top:small top_large:cbd_top:large
SYNTH_JOBS ?= 4
SYNTH_MEMORY_GB ?=
export SYNTH_MEMORY_GB

synth:
	@test -n "$${FLOW_HOME:-}" || { echo "FAIL FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD_DIR)/synth
	@status=0; \
	printf '%s\n' $(SYNTH_RUNS) | tr ':' ' ' | \
	  xargs -P $(SYNTH_JOBS) -L 1 syn/run_synth.sh $(BUILD_DIR)/synth || status=1; \
	echo "Worst setup slack at the slow corner (ps)"; \
	for run in $(SYNTH_RUNS); do \
	  summary=$(BUILD_DIR)/synth/$${run%%:*}/summary.txt; \
	  if [[ -s $$summary ]]; then cat $$summary; else echo "FAIL $${run%%:*} has no result"; status=1; fi; \
	done; \
	exit $$status

# Layout unit by unit, one at a time, outside CI. Units past about 40,000 cells go at the reduced
# size, because a whole layout of them does not fit the machine.
PNR_RUNS ?= ingress:cbd_link_ingress:large decay:cbd_decay:large ctrl:cbd_ctrl:large \
  dma:cbd_dma:large merge:cbd_merge:reduced acct:cbd_acct:reduced \
  frame_stats:cbd_frame_stats:reduced sorter:cbd_sorter:reduced
PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_CORES ?= 4
export PNR_CORES

pnr:
	@test -n "$${FLOW_HOME:-}" || { echo "FAIL FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_DIR)
	@status=0; \
	for run in $(PNR_RUNS); do \
	  IFS=: read -r name top build <<< "$$run"; \
	  syn/run_pnr.sh $(PNR_DIR) $$name $$top $$build || status=1; \
	done; \
	exit $$status

# Reads the reports of finished layouts again
pnr-check:
	@status=0; \
	for run in $(PNR_RUNS); do \
	  syn/check_pnr.py $(PNR_DIR)/$${run%%:*} $${run%%:*} || status=1; \
	done; \
	exit $$status

# Netlist of the small build: reset from X in Icarus and singles in Verilator, outside CI
GATE_ARGS ?=

gate:
	$(PYTHON) dv/gate/run_gate.py $(GATE_ARGS)

clean:
	rm -rf $(BUILD_DIR)/test $(BUILD_DIR)/elab $(BUILD_DIR)/formal $(BUILD_DIR)/model \
	  $(BUILD_DIR)/mutants $(BUILD_DIR)/synth $(BUILD_DIR)/pnr $(BUILD_DIR)/gate
