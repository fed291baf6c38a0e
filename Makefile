# Trowbridge-NVMe build and test entry points

SHELL := /bin/bash
BUILD ?= build
JOBS ?= $(shell nproc)
BUILDS := client enterprise

include tools/tools.mk

export SIM_RUN SIM_SEED SIM_RANDOM_STATE SIM_BUILD_ERROR ELAB_RUN

.PHONY: all ci lint test elab model formal coverage mutants mutants-draw planted clean corrupt-full

all: ci

# lint and elab first, then the long checks side by side, so that no core
# waits for the tail of one of them. Each check's output is printed whole when
# it ends. The runs are limited in CPU seconds, not wall seconds.
CI_CHECKS = test formal mutants coverage

ci: lint elab
	@start=$$(date +%s); rc=0; \
	$(MAKE) --no-print-directory -k -j $(words $(CI_CHECKS)) --output-sync=target \
	  $(addprefix ci-,$(CI_CHECKS)) || rc=$$?; \
	echo "ci: checks ended with status $$rc after $$(( $$(date +%s) - start )) s on $(JOBS) jobs"; \
	exit $$rc

ci-%:
	@start=$$(date +%s); rc=0; \
	$(MAKE) --no-print-directory $* || rc=$$?; \
	echo "ci: $* ended with status $$rc after $$(( $$(date +%s) - start )) s"; \
	exit $$rc

lint:
	@set -e; for b in $(BUILDS); do \
	  echo "lint: verilator $$b"; \
	  verilator --lint-only -Wall rtl/lint/verilator.vlt -f rtl/tnv_$$b.f --top-module tnv_$${b}_top; \
	  echo "lint: slang $$b"; \
	  slang -q -Werror -f rtl/tnv_$$b.f --top tnv_$${b}_top; \
	done; echo "lint: passed"

test:
	@dv/run_tests.sh $(BUILD)/test $(JOBS)

elab:
	@set -e; for b in $(BUILDS); do \
	  echo "elab: $$b"; \
	  $(ELAB_RUN) --top tnv_$${b}_top -f rtl/tnv_$$b.f; \
	done; echo "elab: passed"

model:
	@model/run.sh $(BUILD)/model

formal:
	@formal/run.sh $(BUILD)/formal

coverage:
	@dv/coverage/run.sh $(BUILD)/coverage $(JOBS)

mutants:
	@dv/mutants/run.sh $(BUILD)/mutants $(JOBS)

# Deliberate test bugs of the reset and queue rules, outside CI
planted:
	@dv/planted/run.sh $(BUILD)/planted $(JOBS)

# Full corrupted PRP, SGL and PI runs on the enterprise build, outside CI
CORRUPT_SEEDS ?= 1 2 3
corrupt-full:
	@dv/run_corrupt.sh $(BUILD)/corrupt-full "$(CORRUPT_SEEDS)" 2

clean:
	rm -rf $(BUILD)

include tools/synth.mk
include tools/pnr.mk
