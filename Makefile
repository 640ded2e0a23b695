# =============================================================================
# Makefile
# Lint, elaboration, tests and models
# =============================================================================

SHELL  := /bin/bash
NPROC  ?= $(shell nproc)
BUILDS := d i d_small i_small
# Yosys reads the whole design of each variant at the reduced sizes; the
# full-size builds differ only in array depths and instance counts, and are
# elaborated by both linters
ELAB_BUILDS := d_small i_small
export TMPDIR ?= /tmp

top_of = pbl_top_$(firstword $(subst _, ,$(1)))

.PHONY: ci lint elab test test-long mutants formal model clean

# One stage of make ci with its wall time and the CPU seconds of the stage and
# every process under it (GNU time, Debian package time). Every stage runs, and
# make ci fails at the end if any of them failed.
CI_TIMES := build/ci/times.txt
timed = mkdir -p build/ci; \
	/usr/bin/time -q -f "%e %U %S" -o build/ci/$(1).time $(MAKE) $(2); status=$$?; \
	tail -n 1 build/ci/$(1).time | awk -v stage=$(1) -v status=$$status \
	  '{ printf "stage %-8s wall %6.0f s  CPU %7.0f s%s\n", stage, $$1, $$2 + $$3, \
	     status ? "  failed" : "" }' | tee -a $(CI_TIMES)

ci:
	@rm -f $(CI_TIMES)
	@$(call timed,lint,-j$(NPROC) lint elab)
	@$(call timed,test,test COVERAGE=1)
	@$(call timed,coverage,coverage-report)
	@$(call timed,mutants,mutants)
	@$(call timed,formal,formal)
	@awk '{ wall += $$4; cpu += $$7; failed += ($$9 == "failed") } \
	  END { printf "make ci  wall %6.0f s  CPU %7.0f s  %d stages failed\n", wall, cpu, failed; \
	        exit (NR != 5 || failed != 0) }' $(CI_TIMES)

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every shipped build
# -----------------------------------------------------------------------------
lint: format-check $(addprefix lint-,$(BUILDS))

# Every SystemVerilog file under rtl/ and dv/ as verible-verilog-format leaves it
FORMAT_FILES = $(shell git ls-files 'rtl/*.sv' 'rtl/*.svh' 'dv/*.sv' 'dv/*.svh')

# One run checks every file. --verify leaves the files untouched, and verible
# takes several files only with --inplace. A file that does not parse fails.
.PHONY: format format-check
format-check:
	@verible-verilog-format --flagfile=rtl/format.flags --verify --inplace \
	  --failsafe_success=false $(FORMAT_FILES)

format:
	verible-verilog-format --flagfile=rtl/format.flags --inplace $(FORMAT_FILES)

lint-%:
	verilator --lint-only -Wall rtl/lint.vlt -f rtl/pbl_$*.f --top-module $(call top_of,$*)
	slang -f rtl/pbl_$*.f --top $(call top_of,$*) --error-limit=50 -Werror

# -----------------------------------------------------------------------------
# Elaboration: latches, loops, undriven and multiply driven nets
# -----------------------------------------------------------------------------
elab: $(addprefix elab-,$(ELAB_BUILDS))

elab-%:
	mkdir -p build/elab
	yosys -q -l build/elab/$*.log -p "read_slang -f rtl/pbl_$*.f --top $(call top_of,$*); \
	  tcl syn/elab.tcl"

# -----------------------------------------------------------------------------
# Simulation
# -----------------------------------------------------------------------------
# COVERAGE=1 builds every bench with coverage and keeps each passing test's data
test:
	python3 dv/run.py $(if $(filter 1,$(COVERAGE)),--coverage)

test-long:
	python3 dv/run.py --long $(if $(filter 1,$(COVERAGE)),--coverage)

# Deliberate test bugs from dv/mutants/mutants.tsv, rows in state ci
mutants:
	python3 dv/mutants/run.py

# -----------------------------------------------------------------------------
# Formal: SymbiYosys proofs at small sizes, one run per task
# -----------------------------------------------------------------------------
FORMAL_TASKS := fifo:depth4 fifo:depth6 credit:max4 rr_arb:n4 rr_arb:n5 \
                xbar_voq:order xbar_alloc:safety xbar_alloc:progress xbar_in:order xbar_out:order xbar_out:cover \
                l2_mshr:prove l2_mshr:cover l2_mshr:fetch_d l2_mshr:fetch_i \
                l1_mshr:prove l1_fence:fence_d l1_fence:fence_i

formal: $(addprefix formal-,$(subst :,.,$(FORMAL_TASKS)))

formal-%:
	mkdir -p build/formal
	sby -f --prefix build/formal/$* dv/formal/$(basename $*).sby $(subst .,,$(suffix $*))

# -----------------------------------------------------------------------------
# Coverage: lines, branches and cover points of the tests that CI runs
# -----------------------------------------------------------------------------
.PHONY: coverage coverage-report

# Runs every bench that CI runs with coverage, then reports
coverage:
	python3 dv/run.py --coverage
	$(MAKE) coverage-report

# Merges and reports the data of the last coverage run, building nothing
coverage-report:
	python3 dv/coverage/report.py

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------
model:
	$(MAKE) -C model

clean:
	rm -rf build

include syn/synth.mk
include syn/gate.mk
