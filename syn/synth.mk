# =============================================================================
# synth.mk
# Unit synthesis, timing and layout targets
# =============================================================================

SYN_DIR    := build/syn
SYN_PERIOD := 1876
SYN_UNITS  := l1 l2_slice xbar regs reconfig sys_d sys_i l2_sys
SYN_NLDM   := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SYN_CELLS  := AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 \
              OA_RVT_SS_nldm_211120 SIMPLE_RVT_SS_nldm_211120
SYN_LIBS   := $(foreach cell,$(SYN_CELLS),$(SYN_DIR)/lib/asap7sc7p5t_$(cell).lib)

# Full-size units
syn_top_l1          := pbl_l1
syn_file_l1         := rtl/l1/pbl_l1.sv
syn_params_l1       := -G VARIANT=VARIANT_D -G NUM_SLICE=16

syn_top_l2_slice    := pbl_l2_slice
syn_file_l2_slice   := rtl/l2/pbl_l2_slice.sv
syn_params_l2_slice := -G SLICE_SETS=256

syn_top_xbar        := pbl_xbar
syn_file_xbar       := rtl/xbar/pbl_xbar.sv
syn_params_xbar     := -G NUM_SM=16 -G NUM_SLICE=16 -G HOST_PORT=1

syn_top_regs        := pbl_regs
syn_file_regs       := rtl/top/pbl_regs.sv
syn_params_regs     := -G NUM_SM=16 -G NUM_SLICE=16 -G SLICE_SETS=256

syn_top_reconfig    := pbl_reconfig
syn_file_reconfig   := rtl/top/pbl_reconfig.sv
syn_params_reconfig := -G VARIANT=VARIANT_D -G NUM_SM=16 -G NUM_SLICE=16

syn_top_sys_d       := pbl_sys_d
syn_file_sys_d      := rtl/sys/pbl_sys_d.sv
syn_params_sys_d    :=

syn_top_sys_i       := pbl_sys_i
syn_file_sys_i      := rtl/sys/pbl_sys_i.sv
syn_params_sys_i    := -G NUM_SLICE=16

# The variant I system engine of a slice, which the slice unit (variant D)
# leaves out
syn_top_l2_sys      := pbl_l2_sys
syn_file_l2_sys     := rtl/l2/pbl_l2_sys.sv
syn_params_l2_sys   :=

.PHONY: synth $(addprefix synth-,$(SYN_UNITS)) flops $(addprefix flops-,$(SYN_UNITS))

# -----------------------------------------------------------------------------
# Synthesis and slow-corner timing
# -----------------------------------------------------------------------------
# Units run one after another to keep the memory peak to one Yosys run.
.NOTPARALLEL: synth

synth: $(addprefix synth-,$(SYN_UNITS))
	@for unit in $(SYN_UNITS); do \
	  echo "== $$unit"; \
	  grep -E "cells$$|Chip area" $(SYN_DIR)/$$unit/stat.txt; \
	  grep -E "^(wns|tns)|failing endpoints" $(SYN_DIR)/$$unit/sta.txt; \
	done

$(addprefix synth-,$(SYN_UNITS)): synth-%: $(SYN_LIBS)
	mkdir -p $(SYN_DIR)/$* /tmp/pbl-syn-$*
	SYN_TOP=$(syn_top_$*) SYN_FILE=$(syn_file_$*) SYN_PARAMS="$(syn_params_$*)" \
	  SYN_OUT=$(SYN_DIR)/$* SYN_LIB_DIR=$(SYN_DIR)/lib SYN_PERIOD=$(SYN_PERIOD) TMPDIR=/tmp/pbl-syn-$* \
	  yosys -q -l $(SYN_DIR)/$*/yosys.log -c syn/synth.tcl
	SYN_TOP=$(syn_top_$*) SYN_OUT=$(SYN_DIR)/$* SYN_LIB_DIR=$(SYN_DIR)/lib \
	  SYN_PERIOD=$(SYN_PERIOD) sta -no_init -exit syn/sta.tcl > $(SYN_DIR)/$*/sta.txt

# Flip-flops and macros per sub-unit, from elaboration alone
flops: $(addprefix flops-,$(SYN_UNITS))

$(addprefix flops-,$(SYN_UNITS)): flops-%:
	mkdir -p $(SYN_DIR)/$*
	SYN_TOP=$(syn_top_$*) SYN_FILE=$(syn_file_$*) SYN_PARAMS="$(syn_params_$*)" \
	  SYN_OUT=$(SYN_DIR)/$* TMPDIR=/tmp yosys -q -l $(SYN_DIR)/$*/flops.log -c syn/flops.tcl
	cat $(SYN_DIR)/$*/flops.txt

# Cell libraries unpacked once for Yosys and OpenSTA
$(SYN_DIR)/lib/%.lib: $(SYN_NLDM)/%.lib.gz
	mkdir -p $(dir $@)
	gzip -dc $< > $@

# -----------------------------------------------------------------------------
# Whole-unit timing at the reduced size
# -----------------------------------------------------------------------------
# A path that crosses more than one sub-unit boundary in a cycle is seen only
# here. The L1 and the slice differ by variant in their logic, the crossbar
# does not.
WHOLE_BUILDS ?= l1-D l1-I l2_slice-D l2_slice-I xbar-D
WHOLE_FLOW    = $(MAKE) --no-print-directory -C $(SYN_DIR)/whole/$$build -f $(FLOW_HOME)/Makefile \
                  DESIGN_CONFIG=$(CURDIR)/syn/config.mk PBL_UNIT=$${build%-*} \
                  PBL_VARIANT=$${build\#\#*-} WORK_HOME=$(CURDIR)/$(SYN_DIR)/whole/$$build \
                  NUM_CORES=$(PNR_CORES)

.PHONY: synth-whole

# Builds run one after another, because a whole slice takes several GB in
# synthesis.
synth-whole:
	for build in $(WHOLE_BUILDS); do \
	  mkdir -p $(SYN_DIR)/whole/$$build /tmp/pbl-syn-$$build; \
	  TMPDIR=/tmp/pbl-syn-$$build $(WHOLE_FLOW) synth || exit 1; \
	  $(WHOLE_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/whole_sta.tcl RUN_LOG_NAME_STEM=whole_sta \
	    || exit 1; \
	done
	python3 syn/whole_report.py $(SYN_DIR)/whole $(WHOLE_BUILDS)

# -----------------------------------------------------------------------------
# Reduced unit layouts in the OpenROAD flow
# -----------------------------------------------------------------------------
# The L1, the crossbar and the slice are past 40,000 cells at the reduced size,
# so they are laid out by their sub-units. Units without a variant parameter
# are laid out once, as variant D. The largest builds come first, so that the
# parallel jobs end close together.
PNR_BUILDS ?= l2_sys-D l2_data_bank-D l2_tag_front-D l1_fence-I l1_fence-D l1_lines-D \
              l2_wbb-D l1_data-D l2_mem_axi-D l2_mshr_table-D l1_mshr-D l2_mshr_lines-D \
              sys_d-D l1_rsp-D xbar_voq-D l2_mshr_lists-D l1_out-D l2_tag_back-I \
              l2_tag_back-D xbar_dst-D regs-I xbar_in-D regs-D sys_i-D l1_pipe-D \
              xbar_out-D l2_data_rsp-D reconfig-D reconfig-I l2_atomic-D l2_inq_part-D \
              l2_inq_store-D l2_maint-D xbar_alloc-D
PNR_TARGET ?= finish
PNR_PLACE_ODB ?= 3_place.odb

# The detailed router of one build took up to 13 GB (l1_mshr-D), and the
# system ended routers that ran beside others. One build runs for every 14 GB
# of memory and two cores, on an equal share of at most four cores.
PNR_NPROC  := $(shell nproc)
PNR_MEM_GB := $(shell awk '/^MemTotal/ { print int($$2 / 1048576) }' /proc/meminfo)
PNR_JOBS   ?= $(shell n=$$(( $(PNR_MEM_GB) / 14 )); c=$$(( $(PNR_NPROC) / 2 )); \
                [ $$c -lt $$n ] && n=$$c; [ $$n -lt 1 ] && n=1; echo $$n)
PNR_CORES  ?= $(shell c=$$(( $(PNR_NPROC) / $(PNR_JOBS) )); [ $$c -gt 4 ] && c=4; \
                [ $$c -lt 1 ] && c=1; echo $$c)

PNR_FLOW    = $(MAKE) --no-print-directory -j1 -C $(SYN_DIR)/pnr/$$build -f $(FLOW_HOME)/Makefile \
                DESIGN_CONFIG=$(CURDIR)/syn/config.mk PBL_UNIT=$${build%-*} \
                PBL_VARIANT=$${build\#\#*-} WORK_HOME=$(CURDIR)/$(SYN_DIR)/pnr/$$build \
                NUM_CORES=$(PNR_CORES)

.PHONY: pnr pnr-corners pnr-report pnr-place-resized pnr-place-timing \
        $(addprefix pnr-build-,$(PNR_BUILDS))

# Every build runs, in build/syn/pnr/<unit>-<variant> with its output in
# make.log there, even after another has failed. A finished build is timed at
# every corner on its routed parasitics, and the target then fails unless
# every build is routed clean at both corners (pnr-report).
pnr:
	@echo "pnr: $(words $(PNR_BUILDS)) builds, $(PNR_JOBS) at a time on $(PNR_CORES) cores each"
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(PNR_JOBS) $(addprefix pnr-build-,$(PNR_BUILDS)) || status=1; \
	if [ "$(PNR_TARGET)" = finish ]; then $(MAKE) --no-print-directory pnr-report || status=1; fi; \
	exit $$status

$(addprefix pnr-build-,$(PNR_BUILDS)): pnr-build-%:
	@build=$*; mkdir -p $(SYN_DIR)/pnr/$$build; \
	echo "pnr: $$build started $$(date +%H:%M)"; \
	if { $(PNR_FLOW) $(PNR_TARGET) && \
	     { [ "$(PNR_TARGET)" != finish ] || $(PNR_CORNERS); }; } \
	     > $(SYN_DIR)/pnr/$$build/make.log 2>&1; then \
	  echo "pnr: $$build ended $$(date +%H:%M)"; \
	else \
	  echo "pnr: $$build failed $$(date +%H:%M), see $(SYN_DIR)/pnr/$$build/make.log"; \
	  tail -n 5 $(SYN_DIR)/pnr/$$build/make.log; exit 1; \
	fi

# Routed timing at every corner of finished builds
PNR_CORNERS = $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/route_sta.tcl RUN_LOG_NAME_STEM=6_corners

pnr-corners:
	for build in $(PNR_BUILDS); do \
	  $(PNR_CORNERS) || exit 1; \
	done

# One table of every build in PNR_BUILDS. A build that is missing, not clean
# or not parsed fails the target.
pnr-report:
	python3 syn/pnr_report.py $(SYN_DIR)/pnr $(PNR_BUILDS)

# Global placement and its repair only, for `make pnr-place-timing
# PNR_PLACE_ODB=3_4_place_resized.odb`
pnr-place-resized:
	for build in $(PNR_BUILDS); do \
	  mkdir -p $(SYN_DIR)/pnr/$$build; \
	  $(PNR_FLOW) $(CURDIR)/$(SYN_DIR)/pnr/$$build/results/asap7/pbl_$${build%-*}_$${build##*-}/base/3_4_place_resized.odb \
	    || exit 1; \
	done

# Slow-corner timing with placement parasitics, after `make pnr PNR_TARGET=place`
# (PNR_PLACE_ODB=3_4_place_resized.odb times the netlist after global placement
# and its repair, before detailed placement)
pnr-place-timing:
	for build in $(PNR_BUILDS); do \
	  $(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/place_sta.tcl PBL_PLACE_ODB=$(PNR_PLACE_ODB) \
	    RUN_LOG_NAME_STEM=place_sta || exit 1; \
	done
