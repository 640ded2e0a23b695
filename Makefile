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

# One make stage with its wall time
timed = start=$$(date +%s); $(MAKE) $(2) && echo "$(1) took $$(( $$(date +%s) - start )) s"

ci:
	$(call timed,lint and elab,-j$(NPROC) lint elab)
	$(call timed,test,test)
	$(call timed,mutants,mutants)
	$(call timed,formal,formal)

# -----------------------------------------------------------------------------
# Lint: Verilator -Wall and slang on every shipped build
# -----------------------------------------------------------------------------
lint: $(addprefix lint-,$(BUILDS))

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
test:
	python3 dv/run.py

test-long:
	python3 dv/run.py --long

# Deliberate test bugs from dv/mutants/mutants.tsv, rows in state ci
mutants:
	python3 dv/mutants/run.py

# -----------------------------------------------------------------------------
# Formal: SymbiYosys proofs at small sizes, one run per task
# -----------------------------------------------------------------------------
FORMAL_TASKS := fifo:depth4 fifo:depth6 credit:max4 rr_arb:n4 rr_arb:n5 \
                xbar_voq:order xbar_alloc:safety xbar_alloc:progress \
                l2_mshr:prove l2_mshr:cover l2_mshr:fetch_d l2_mshr:fetch_i

formal: $(addprefix formal-,$(subst :,.,$(FORMAL_TASKS)))

formal-%:
	mkdir -p build/formal
	sby -f --prefix build/formal/$* dv/formal/$(basename $*).sby $(subst .,,$(suffix $*))

# -----------------------------------------------------------------------------
# Coverage: lines, branches and cover points of the unit testbenches, outside CI
# -----------------------------------------------------------------------------
.PHONY: coverage

coverage:
	python3 dv/coverage/run.py

# -----------------------------------------------------------------------------
# Protocol models, outside CI
# -----------------------------------------------------------------------------
model:
	$(MAKE) -C model

clean:
	rm -rf build

include syn/synth.mk
