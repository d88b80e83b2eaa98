BUILDS      := large small
BUILD_DIR   := build
PYTHON      ?= python3
VERILATOR   ?= verilator
SLANG       ?= slang
YOSYS       ?= yosys
RUMUR       ?= rumur
CC_MODEL    ?= cc
TESTS       ?=
JOBS        ?= $(shell nproc)

.PHONY: all lint lint-verilator lint-slang regs regs-check test test-long coverage elab $(addprefix elab-,$(BUILDS)) formal model mutants clean

all: lint test elab

regs:
	$(PYTHON) scripts/regmap.py

regs-check:
	$(PYTHON) scripts/regmap.py --check

lint: regs-check lint-verilator lint-slang

lint-verilator:
	@for b in $(BUILDS); do \
	  echo "verilator -Wall, $$b build"; \
	  $(VERILATOR) --lint-only -Wall rtl/lint.vlt -f rtl/dzh_t2t_$$b.f --top-module dzh_t2t || exit 1; \
	done

# slang runs with its default warning set, every warning an error
lint-slang:
	@for b in $(BUILDS); do \
	  echo "slang, $$b build"; \
	  $(SLANG) -q --error-limit=50 -Werror -f rtl/dzh_t2t_$$b.f --top dzh_t2t || exit 1; \
	done

test:
	$(PYTHON) scripts/run_tests.py --coverage --jobs $(JOBS) $(if $(TESTS),--only $(TESTS))

# tests too long for CI
test-long:
	$(PYTHON) scripts/run_tests.py --out $(BUILD_DIR)/long --timeout 7200 --jobs $(JOBS) \
	  --list $(wildcard dv/lists/long/*.tests) $(if $(TESTS),--only $(TESTS))

# make test leaves one coverage data file per test, and this target only merges and reports them
coverage:
	$(PYTHON) scripts/coverage.py

# The RAM wrappers map large arrays to the fakeram macros under SYNTHESIS, which read_slang
# defines, so the macros are declared as black boxes. The builds elaborate as separate goals so
# that make -j runs them side by side.
elab: $(addprefix elab-,$(BUILDS))

$(addprefix elab-,$(BUILDS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "yosys read_slang, $* build"
	@$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log \
	  -p "read_slang syn/fakeram_blackbox.sv -f rtl/dzh_t2t_$*.f --top dzh_t2t; script syn/elab.ys" >/dev/null || \
	  { grep -E "ERROR|Warning" $(BUILD_DIR)/elab/$*.log | head -40; exit 1; }
	@if grep -q "Warning" $(BUILD_DIR)/elab/$*.log; then grep "Warning" $(BUILD_DIR)/elab/$*.log | head -40; exit 1; fi

# proofs run two at a time unless JOBS is given
formal:
	$(PYTHON) formal/run_formal.py --jobs $(if $(filter command line environment,$(origin JOBS)),$(JOBS),2)

model:
	@mkdir -p $(BUILD_DIR)/model
	@for m in model/*.m; do \
	  n=$$(basename $$m .m); \
	  echo "rumur $$n"; \
	  $(RUMUR) --deadlock-detection stuck --output $(BUILD_DIR)/model/$$n.c $$m || exit 1; \
	  $(CC_MODEL) -std=c11 -O2 -mcx16 -o $(BUILD_DIR)/model/$$n $(BUILD_DIR)/model/$$n.c -lpthread || exit 1; \
	  timeout 300 $(BUILD_DIR)/model/$$n || exit 1; \
	done

clean:
	rm -rf $(BUILD_DIR)

mutants:
	$(PYTHON) scripts/mutants.py run --jobs $(JOBS)

include syn/synth.mk
