# Dashoguz-PRML build and check targets

include tools/tools.mk

BUILDS      := large small
PYTHON      ?= python3
JOBS        ?= $(shell nproc)
SEED        ?= 1

.PHONY: all lint test elab ci clean codegen

all: lint elab test

# Lint both builds with Verilator and slang
lint:
	@for build in $(BUILDS); do \
	  echo "lint: verilator -Wall, $$build build"; \
	  verilator --lint-only -Wall dv/lint/waivers.vlt -F rtl/dsg_$$build.f --top-module dsg_top || exit 1; \
	  echo "lint: slang, $$build build"; \
	  slang -q -F rtl/dsg_$$build.f --top dsg_top || exit 1; \
	done
	@echo "lint: clean"

# Run every registered test under both simulators
test:
	$(PYTHON) dv/run_tests.py --jobs $(JOBS) --seed $(SEED)

# Elaborate both builds and refuse latches, loops and bad drivers
elab:
	@for build in $(BUILDS); do \
	  echo "elab: $$build build"; \
	  $(call ELABORATE,rtl/dsg_$$build.f) || exit 1; \
	done
	@echo "elab: clean"

# Check that the generated code table matches its generator
codegen:
	$(PYTHON) rtl/dsg_code_gen.py --check

ci: lint elab test

clean:
	rm -rf build
