# =============================================================================
# gate.mk
# Gate-level netlists, top-level test and start from X
# =============================================================================

GATE_DIR     := build/gate
GATE_VARIANTS := d i
GATE_RTL     := $(shell find rtl -name '*.sv') rtl/pbl_rtl.f
GATE_MODELS  := $(GATE_DIR)/cells/asap7_cells.v

# Reduced build of rtl/pbl_d_small.f and rtl/pbl_i_small.f
GATE_NUM_SM    := 4
GATE_NUM_SLICE := 4
GATE_SETS      := 64

gate_enum_d := VARIANT_D
gate_enum_i := VARIANT_I
gate_code_d := 0
gate_code_i := 1
gate_host_d := 1
gate_host_i := 0

# -----------------------------------------------------------------------------
# Units
# -----------------------------------------------------------------------------
# Each unit is one netlist that serves every instance of it, so the top-level
# RTL (pbl_top_*, pbl_core) stays around them. Parameters are name=value
# pairs, given to the netlist in the values of the RTL that instantiates it.
GATE_UNITS_d := regs reconfig sys_d xbar l1 l2_slice
GATE_UNITS_i := regs reconfig sys_i xbar l1 l2_slice

gate_top_l1          := pbl_l1
gate_file_l1         := rtl/l1/pbl_l1.sv
gate_params_l1        = VARIANT=$(1) NUM_SLICE=$(GATE_NUM_SLICE)

gate_top_l2_slice    := pbl_l2_slice
gate_file_l2_slice   := rtl/l2/pbl_l2_slice.sv
gate_params_l2_slice  = VARIANT=$(1) SLICE_SETS=$(GATE_SETS)

gate_top_xbar        := pbl_xbar
gate_file_xbar       := rtl/xbar/pbl_xbar.sv
gate_params_xbar      = NUM_SM=$(GATE_NUM_SM) NUM_SLICE=$(GATE_NUM_SLICE) HOST_PORT=$(2)

gate_top_regs        := pbl_regs
gate_file_regs       := rtl/top/pbl_regs.sv
gate_params_regs      = VARIANT=$(1) NUM_SM=$(GATE_NUM_SM) NUM_SLICE=$(GATE_NUM_SLICE) \
                        SLICE_SETS=$(GATE_SETS)

gate_top_reconfig    := pbl_reconfig
gate_file_reconfig   := rtl/top/pbl_reconfig.sv
gate_params_reconfig  = VARIANT=$(1) NUM_SM=$(GATE_NUM_SM) NUM_SLICE=$(GATE_NUM_SLICE)

gate_top_sys_d       := pbl_sys_d
gate_file_sys_d      := rtl/sys/pbl_sys_d.sv
gate_params_sys_d     =

gate_top_sys_i       := pbl_sys_i
gate_file_sys_i      := rtl/sys/pbl_sys_i.sv
gate_params_sys_i     = NUM_SLICE=$(GATE_NUM_SLICE)

gate_netlist = $(GATE_DIR)/$(1)/$(2)/$(gate_top_$(2)).v
gate_netlists = $(foreach unit,$(GATE_UNITS_$(1)),$(call gate_netlist,$(1),$(unit)))

.PHONY: gate-synth gate-test gate-xstart gate-report \
        $(addprefix gate-synth-,$(GATE_VARIANTS)) $(addprefix gate-test-,$(GATE_VARIANTS)) \
        $(addprefix gate-xstart-,$(GATE_VARIANTS))

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# One Yosys run at a time keeps the memory peak to that of the slice.
.NOTPARALLEL: gate-synth $(addprefix gate-synth-,$(GATE_VARIANTS))

gate-synth: $(addprefix gate-synth-,$(GATE_VARIANTS))

# Yosys is given the enumerator, and the netlist the value it stands for.
#
# Each run gets its own empty TMPDIR. Yosys keeps the merged Liberty that it
# hands to ABC under TMPDIR (yosys-liberty-scl-cache-<uid>), shared by every run
# on the machine, and its key does not change with the order of the libraries,
# so a file merged in another order by another run would be used. The path
# stays short because ABC hangs on a long TMPDIR.
GATE_TMP := /tmp/pbl-gate

define gate_unit_rule
$(call gate_netlist,$(1),$(2)): $(SYN_LIBS) $(GATE_RTL) syn/synth.tcl syn/gate.tcl
	mkdir -p $$(@D)
	rm -rf $(GATE_TMP)/$(1)-$(2) && mkdir -p $(GATE_TMP)/$(1)-$(2)
	SYN_TOP=$(gate_top_$(2)) SYN_FILE=$(gate_file_$(2)) \
	  SYN_PARAMS="$$(addprefix -G ,$$(call gate_params_$(2),$(gate_enum_$(1)),$(gate_host_$(1))))" \
	  GATE_PARAMS="$$(call gate_params_$(2),$(gate_code_$(1)),$(gate_host_$(1)))" \
	  SYN_OUT=$$(@D) SYN_LIB_DIR=$(SYN_DIR)/lib SYN_PERIOD=$(SYN_PERIOD) \
	  TMPDIR=$(GATE_TMP)/$(1)-$(2) \
	  /usr/bin/time -q -f "%e %U %S %M" -o $$(@D)/time.txt \
	  yosys -q -l $$(@D)/yosys.log -c syn/gate.tcl
endef

$(foreach variant,$(GATE_VARIANTS),$(foreach unit,$(GATE_UNITS_$(variant)), \
  $(eval $(call gate_unit_rule,$(variant),$(unit)))))

$(foreach variant,$(GATE_VARIANTS), \
  $(eval gate-synth-$(variant): $(call gate_netlists,$(variant))))

# -----------------------------------------------------------------------------
# Simulation models
# -----------------------------------------------------------------------------
# Cell models come from the Liberty functions of the libraries that synthesis
# maps to. The macros have their own models under dv/gate.
GATE_CELL_LIBS := $(SYN_LIBS) $(SYN_NLDM)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib

$(GATE_MODELS): $(GATE_CELL_LIBS)
	mkdir -p $(@D)
	yosys -q -l $(@D)/yosys.log -p "read_liberty -ignore_miss_func $(GATE_CELL_LIBS); \
	  write_verilog -noattr $@"

GATE_MACRO_MODELS := dv/gate/pbl_gate_ram_sp.sv dv/gate/pbl_gate_ram_2p.sv dv/gate/pbl_gate_macros.sv

# -----------------------------------------------------------------------------
# Top-level test on the netlists
# -----------------------------------------------------------------------------
# rand_small of dv/top/tb.sv in Verilator, with the flags and pass rule of
# dv/run.py. The units of GATE_UNITS_<variant> are netlists and the others
# RTL, so one unit can be run alone (GATE_UNITS_d=l1).
GATE_JOBS ?= 2
GATE_TEST ?= rand_small
GATE_SEED ?= 1

gate-test: $(addprefix gate-test-,$(GATE_VARIANTS))

$(addprefix gate-test-,$(GATE_VARIANTS)): gate-test-%: gate-synth-% $(GATE_MODELS)
	python3 dv/gate/run.py $* --test $(GATE_TEST) --seed $(GATE_SEED) --jobs $(GATE_JOBS) \
	  --units $(GATE_UNITS_$*)

# -----------------------------------------------------------------------------
# Start from X in Icarus Verilog
# -----------------------------------------------------------------------------
# Icarus needs about 18 kB per cell to compile a netlist, so the top of about
# 2.5 million cells does not fit in the memory of a build machine. Each unit
# netlist of the top is started from X on its own, with idle inputs.
#
# The specification makes one cycle of reset enough, so the benches hold reset
# for one cycle, the shortest allowed.
GATE_RESET_CYCLES ?= 1

# Icarus runs without its nodangle functor, which did not end in 11 minutes on
# the crossbar netlist, where it removes about a million cell-internal nets.
GATE_IVL_LIB := $(abspath $(dir $(realpath $(shell command -v iverilog)))../lib/ivl)

$(GATE_DIR)/ivl/vvp.conf: $(GATE_IVL_LIB)/vvp.conf
	rm -rf $(@D) && mkdir -p $(@D)
	ln -s $(GATE_IVL_LIB)/* $(@D)/
	rm $@ && grep -v "^functor:nodangle" $< > $@

gate-xstart: $(addprefix gate-xstart-,$(GATE_VARIANTS))

# One bench per unit, all run, and the target fails if any unit fails
$(addprefix gate-xstart-,$(GATE_VARIANTS)): gate-xstart-%: gate-synth-% $(GATE_MODELS) \
    $(GATE_DIR)/ivl/vvp.conf
	@status=0; for unit in $(GATE_UNITS_$*); do \
	  top=pbl_$$unit; dir=$(GATE_DIR)/xstart/$*/$$unit; mkdir -p $$dir; \
	  python3 dv/gate/xstart_unit.py $(GATE_DIR)/$*/$$unit/$$top.v $$top $$dir/tb.v || exit 1; \
	  /usr/bin/time -q -f "%e %U %S %M" -o $$dir/build.time \
	    iverilog -B $(CURDIR)/$(GATE_DIR)/ivl -g2012 -o $$dir/sim.vvp -s xstart_unit_tb $$dir/tb.v \
	    $(GATE_DIR)/$*/$$unit/$$top.v $(GATE_MODELS) $(GATE_MACRO_MODELS) > $$dir/build.log 2>&1 \
	    || { echo "FAIL $*/$$unit: build, see $$dir/build.log"; status=1; continue; }; \
	  /usr/bin/time -q -f "%e %U %S %M" -o $$dir/run.time \
	    vvp -n $$dir/sim.vvp +reset_cycles=$(GATE_RESET_CYCLES) > $$dir/run.log 2>&1; \
	  if [ $$? -eq 0 ] && grep -q "^TEST PASSED xstart" $$dir/run.log; then \
	    echo "PASS $*/$$unit"; \
	  else \
	    echo "FAIL $*/$$unit, see $$dir/run.log"; grep -m 10 "cycle\|TEST" $$dir/run.log; status=1; \
	  fi; \
	done; exit $$status
