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
                 --x-initial unique --x-assign unique \
                 -CFLAGS "-O1 -std=c++17" --Mdir
VL_MAKE_JOBS   = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# Cache the C++ compile, so a rebuild or a mutant compiles only the files that changed
export OBJCACHE   ?= $(if $(shell command -v ccache),ccache)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache

export TMPDIR := /tmp

.PHONY: all lint elab test model coverage formal formal-deep mutants spike synth top tools-check FORCE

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
	@echo "unit: building $*"
	@mkdir -p $(BUILD)/unit/$*
	@$(VERILATOR) $(VL_TEST_FLAGS) $(BUILD)/unit/$* -o Vtb --top-module tb_$* \
	  -f dv/unit/$*/sim.f $(wildcard dv/unit/$*/*.c dv/unit/$*/*.cpp) \
	  > $(BUILD)/unit/$*/build.log 2>&1 || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	@$(MAKE) -s $(VL_MAKE_JOBS) -C $(BUILD)/unit/$* -f Vtb_$*.mk Vtb \
	  >> $(BUILD)/unit/$*/build.log 2>&1 || { tail -40 $(BUILD)/unit/$*/build.log; exit 1; }
	@echo "unit: running $* $(PLUSARGS)"
	@cd $(BUILD)/unit/$* && ./Vtb +verilator+rand+reset+2 +verilator+seed+1 $(PLUSARGS) | tee run.log | grep -E '^(PASS|FAIL|ERROR|INFO)' ; \
	  grep -q '^PASS' run.log && ! grep -qE '^(FAIL|ERROR)|Assertion failed|%Error' run.log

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
	  --waive $(MUTANT_WAIVED)

# Line, branch and cover-point coverage of every testbench (outside CI for now).
# COVERAGE_ARGS narrows the run, for example to --part top --build full.
coverage: tools-check
	@python3 scripts/coverage.py --jobs $(JOBS) --out $(BUILD)/cov $(COVERAGE_ARGS)

# SymbiYosys checks of the formal build
formal:
	@FORMAL_JOBS=$(JOBS) formal/run.sh $(BUILD)/formal

# Deeper bounded checks of the formal build, outside CI
formal-deep:
	@FORMAL_JOBS=$(JOBS) FORMAL_SET=deep formal/run.sh $(BUILD)/formal-deep

# Decoder table and reference model against Spike
spike:
	@python3 dv/top/run.py --stage spike --jobs $(JOBS)

# Spike check, then the top-level tests of both builds
top:
	@python3 dv/top/run.py --jobs $(JOBS)

# The top level comes first, because its testbench takes longest to build
test: top $(addprefix unit-,$(UNITS))
	@echo "test: $(words $(UNITS)) unit benches and the top-level tests passed"

# Layout of the layout build, then gate-level checks of its netlist, outside CI
.PHONY: pnr gate
pnr:
	@syn/pnr.sh

gate:
	@python3 dv/gate/run_gate.py --jobs $(JOBS)
