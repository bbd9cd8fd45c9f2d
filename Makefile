# Rakvere-SMT build and test targets

SHELL      := /bin/bash
BUILD      ?= build
VERILATOR  ?= verilator
SLANG      ?= slang
YOSYS      ?= yosys
JOBS       ?= $(shell nproc)
BUILDS     := full mgmt
UNITS      := $(notdir $(wildcard dv/unit/*))

# Verilator writes the C++ here and the recursive make below compiles it, so the
# compile shares the job slots of make -j instead of starting jobs of its own.
VL_TEST_FLAGS := --cc --exe --main --timing --assert -Wno-fatal -Wno-lint -Wno-style \
                 --x-initial unique --x-assign unique

# Compile a unit bench without optimization, because most benches run for
# seconds and take minutes to compile. The rks_exu and rks_iq benches simulate
# for minutes at -O0, so the code that runs every cycle is optimized there.
# Verilator's make leaves the code that runs once (OPT_SLOW) at -O0.
UNITS_OPTIMIZED := rks_exu rks_iq
UNIT_CFLAGS     := -std=c++17
UNIT_OPT         = OPT_FAST=$(if $(filter $*,$(UNITS_OPTIMIZED)),-O1,-O0)

# Verilate the rks_iq bench without Verilator's gate pass. The bench's tasks are
# inlined at every call, and on that code the pass takes about 6 of the 7 CPU
# minutes of the Verilation and leaves the C++ the same size. Without it the bench
# prints the same lines and writes the same coverage data.
UNITS_NO_GATE   := rks_iq
UNIT_VL_FLAGS    = $(if $(filter $*,$(UNITS_NO_GATE)),-fno-gate)
VL_MAKE_JOBS   = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# COVERAGE=1 builds every testbench with line and user coverage under $(COV_DIR)
# and keeps the data of each passing run there for make coverage. The flags are
# those of the top-level runner's coverage build.
COVERAGE      ?=
COV_DIR       := $(BUILD)/cov
VL_COV_FLAGS  := --coverage-line --coverage-user --output-split-cfuncs 500 dv/coverage/testbench.vlt
UNIT_DIR       = $(if $(COVERAGE),$(COV_DIR)/unit,$(BUILD)/unit)/$*
COV_SOURCES   := $(shell find rtl dv/top dv/unit dv/tests -type f 2>/dev/null)

# Cache the C++ compile, so a rebuild or a mutant compiles only the files that changed
export OBJCACHE   ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

export TMPDIR := /tmp

.PHONY: all lint elab test model coverage formal formal-deep mutants spike synth sweep top tools-check FORCE

all: lint elab test

tools-check:
	@for t in $(VERILATOR) $(SLANG) $(YOSYS); do \
	  command -v $$t >/dev/null || { echo "missing tool: $$t"; exit 1; }; done

# Lint every shipped build with Verilator -Wall and slang
lint: tools-check
	@set -e; for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  $(VERILATOR) --lint-only -Wall rtl/waivers.vlt -f rtl/rks_$$b.f --top-module rks_top; \
	  echo "lint: slang $$b"; \
	  $(SLANG) -q -f rtl/rks_$$b.f --top rks_top; \
	done
	@echo "lint: passed"

# Elaborate every shipped build in Yosys and reject latches, loops and bad nets
elab: tools-check
	@set -e; mkdir -p $(BUILD)/elab; for b in $(BUILDS); do \
	  echo "elab: yosys $$b"; \
	  scripts/elab.sh rtl/rks_$$b.f $(BUILD)/elab/$$b.log; \
	done
	@echo "elab: passed"

# Unit testbenches: dv/unit/NAME/sim.f names the sources, tb_NAME is the top.
# Verilator skips a run whose inputs are unchanged, so a built bench is reused.
# PLUSARGS selects a part of a bench, as the mutant rows do.
unit-%: tools-check FORCE
	@echo "unit: building $*$(if $(COVERAGE), with coverage)"
	@mkdir -p $(UNIT_DIR)
	@$(VERILATOR) $(VL_TEST_FLAGS) $(UNIT_VL_FLAGS) -CFLAGS "$(UNIT_CFLAGS)" $(if $(COVERAGE),$(VL_COV_FLAGS)) \
	  --Mdir $(UNIT_DIR) -o Vtb \
	  --top-module tb_$* -f dv/unit/$*/sim.f $(wildcard dv/unit/$*/*.c dv/unit/$*/*.cpp) \
	  > $(UNIT_DIR)/build.log 2>&1 || { tail -40 $(UNIT_DIR)/build.log; echo "unit: $* failed"; exit 1; }
	@$(MAKE) -s $(VL_MAKE_JOBS) -C $(UNIT_DIR) -f Vtb_$*.mk $(UNIT_OPT) Vtb \
	  >> $(UNIT_DIR)/build.log 2>&1 || { tail -40 $(UNIT_DIR)/build.log; echo "unit: $* failed"; exit 1; }
	@echo "unit: running $* $(PLUSARGS)"
	@cd $(UNIT_DIR) && rm -f coverage.dat coverage.failed && \
	  ./Vtb +verilator+rand+reset+2 +verilator+seed+1 $(if $(COVERAGE),+verilator+coverage+file+coverage.dat) \
	  $(PLUSARGS) | tee run.log | grep -E '^(PASS|FAIL|ERROR|INFO)' ; \
	  if grep -q '^PASS' run.log && ! grep -qE '^(FAIL|ERROR)|Assertion failed|%Error' run.log; then \
	    echo "unit: $* passed"; \
	  else \
	    if [ -f coverage.dat ]; then mv coverage.dat coverage.failed; fi; \
	    echo "unit: $* failed"; exit 1; \
	  fi

FORCE:

# Murphi models of the replay rules, outside CI
model:
	@command -v rumur >/dev/null || { echo "model: rumur not found"; exit 1; }
	@model/run.sh $(BUILD)/model

# Synthesize the full-size builds unit by unit with the OpenROAD flow and time
# them linked at the top, outside CI
synth:
	@syn/build.sh full mgmt

# Units whose mutant rows have joined CI
MUTANT_UNITS ?= rks_alloc rks_ckpt rks_disp rks_exu rks_free rks_iq rks_prf rks_regs rks_replay rks_rename rks_rob

# Waived rows, at most two, each with its reason in dv/mutants/README.md
MUTANT_WAIVED := M34

# Run every mutant row on its own copy against its test
mutants: tools-check
	@command -v eqy >/dev/null || { echo "missing tool: eqy"; exit 1; }
	@python3 scripts/mutants.py run -j $(JOBS) --build $(BUILD)/mutants --unit $(MUTANT_UNITS) \
	  --waive $(MUTANT_WAIVED) --baseline $(BUILD)/unit $(COV_DIR)/unit

# Line, branch and cover-point coverage: merge and report the data of the last
# make test COVERAGE=1, and run that first when a source is newer than its data.
# With COVERAGE=1 on the command line, the tests of this make run are taken.
ifneq ($(COVERAGE),)
coverage: test
else
coverage: $(COV_DIR)/tests.done
endif
coverage:
	@python3 scripts/coverage.py --out $(COV_DIR)

$(COV_DIR)/tests.done: $(COV_SOURCES)
	@$(MAKE) --no-print-directory test COVERAGE=1

# SymbiYosys checks of the formal build. The wall-clock limit of a task is only a
# backstop, so it is set twice the script's default to leave room for a loaded
# two-core machine.
FORMAL_TIMEOUT ?= 3600
formal:
	@FORMAL_JOBS=$(JOBS) FORMAL_TIMEOUT=$(FORMAL_TIMEOUT) formal/run.sh $(BUILD)/formal

# Deeper bounded checks of the formal build, outside CI
formal-deep:
	@FORMAL_JOBS=$(JOBS) FORMAL_SET=deep formal/run.sh $(BUILD)/formal-deep

# Decoder table and reference model against Spike
spike:
	@python3 dv/top/run.py --stage spike --jobs $(JOBS) --out $(BUILD)/top

# Spike check, then the top-level tests of both builds
top:
	@python3 dv/top/run.py --jobs $(JOBS) $(if $(COVERAGE),--coverage --out $(COV_DIR)/top,--out $(BUILD)/top)

# Runs that repeat a measurement of make test, outside CI: the register-bound
# suspension mixes on seeds 1 to 3, with suspension off, at TH_IH 103 and at the
# reset thresholds
sweep:
	@python3 dv/top/run.py --jobs $(JOBS) --sweep --out $(BUILD)/sweep

# The top level comes first, because its testbench takes longest to build, and
# the unit benches with the longest builds follow it
UNITS_FIRST := rks_rob rks_prf rks_iq
test: top $(addprefix unit-,$(filter $(UNITS),$(UNITS_FIRST)) $(filter-out $(UNITS_FIRST),$(UNITS)))
	@echo "test: $(words $(UNITS)) unit benches and the top-level tests passed"
	@$(if $(COVERAGE),mkdir -p $(COV_DIR) && touch $(COV_DIR)/tests.done,true)

# Layout of the layout build, then gate-level checks of its netlist, outside CI
.PHONY: pnr gate
pnr:
	@syn/pnr.sh

gate:
	@python3 dv/gate/run_gate.py --jobs $(JOBS) --out $(BUILD)/gate
