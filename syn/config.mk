# =============================================================================
# config.mk
# OpenROAD flow set-up for the reduced unit layouts
# =============================================================================

PBL_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
PBL_UNIT    ?= regs
PBL_VARIANT ?= D
ASAP7    := $(FLOW_HOME)/platforms/asap7

export PLATFORM = asap7

# -----------------------------------------------------------------------------
# Units at the reduced build size
# -----------------------------------------------------------------------------
ifeq ($(PBL_UNIT),l1)
export DESIGN_NAME        = pbl_l1
export VERILOG_TOP_PARAMS = VARIANT VARIANT_$(PBL_VARIANT) NUM_SLICE 4
else ifeq ($(PBL_UNIT),l2_slice)
export DESIGN_NAME        = pbl_l2_slice
export VERILOG_TOP_PARAMS = VARIANT VARIANT_$(PBL_VARIANT) SLICE_SETS 64
else ifeq ($(PBL_UNIT),xbar)
export DESIGN_NAME        = pbl_xbar
export VERILOG_TOP_PARAMS = NUM_SM 4 NUM_SLICE 4 HOST_PORT 1
else ifeq ($(PBL_UNIT),regs)
export DESIGN_NAME        = pbl_regs
export VERILOG_TOP_PARAMS = VARIANT VARIANT_$(PBL_VARIANT) NUM_SM 4 NUM_SLICE 4 SLICE_SETS 64
endif

# Sub-units of the units that are past 40,000 cells at the reduced size. Each
# takes the parameters that its parent passes in the reduced build.
ifeq ($(PBL_UNIT),l2_tag_front)
export DESIGN_NAME        = pbl_l2_tag_front
export VERILOG_TOP_PARAMS = SLICE_SETS 64
# The tag RAM takes its write data from the port, and with BUFx2 alone the
# routed hold at the fast corner stayed 4.1 ps short after global routing
PBL_HOLD_CELLS           := 1
else ifeq ($(PBL_UNIT),l2_tag_back)
export DESIGN_NAME        = pbl_l2_tag_back
export VERILOG_TOP_PARAMS = VARIANT VARIANT_$(PBL_VARIANT) SLICE_SETS 64
else ifeq ($(PBL_UNIT),l2_inq)
export DESIGN_NAME        = pbl_l2_inq
export VERILOG_TOP_PARAMS = SLICE_SETS 64
else ifeq ($(PBL_UNIT),l2_inq_part)
export DESIGN_NAME        = pbl_l2_inq_part
export VERILOG_TOP_PARAMS = SLICE_SETS 64
else ifeq ($(PBL_UNIT),l2_inq_store)
export DESIGN_NAME        = pbl_l2_inq_store
export VERILOG_TOP_PARAMS = SLICE_SETS 64
# Twelve macros fill half the core at 30%, and global routing overflowed in
# the channel between them and the edge once hold repair had added 3,089
# buffers at their write data
PBL_UTILIZATION          := 15
PBL_HOLD_CELLS           := 1
else ifeq ($(PBL_UNIT),l2_mshr)
export DESIGN_NAME        = pbl_l2_mshr
export VERILOG_TOP_PARAMS = SLICE_SETS 64
else ifeq ($(PBL_UNIT),l2_mshr_table)
export DESIGN_NAME        = pbl_l2_mshr_table
else ifeq ($(PBL_UNIT),l2_mshr_lines)
export DESIGN_NAME        = pbl_l2_mshr_lines
export VERILOG_TOP_PARAMS = SLICE_SETS 64
else ifeq ($(PBL_UNIT),l2_mshr_lists)
export DESIGN_NAME        = pbl_l2_mshr_lists
else ifeq ($(PBL_UNIT),l2_data_bank)
export DESIGN_NAME        = pbl_l2_data_bank
export VERILOG_TOP_PARAMS = SLICE_SETS 64
else ifeq ($(PBL_UNIT),l2_data_rsp)
export DESIGN_NAME        = pbl_l2_data_rsp
else ifeq ($(PBL_UNIT),l2_wbb)
export DESIGN_NAME        = pbl_l2_wbb
# Each of the four sector macros takes 288 write data bits from the port.
# Detailed placement could not place 568 cells once 8,400 BUFx2 hold buffers
# were in.
PBL_HOLD_CELLS           := 1
else ifeq ($(PBL_UNIT),l2_mem_axi)
export DESIGN_NAME        = pbl_l2_mem_axi
# The read data reaches the read-table macro from the port. With 10 ps of
# margin after clock tree synthesis the routed build still missed hold by
# 8.8 ps at the fast corner on these paths.
PBL_HOLD_CELLS           := 1
PBL_HOLD_MARGIN          := 30
else ifeq ($(PBL_UNIT),xbar_in)
export DESIGN_NAME        = pbl_xbar_in
export VERILOG_TOP_PARAMS = NUM_SLICE 4
else ifeq ($(PBL_UNIT),xbar_out)
export DESIGN_NAME        = pbl_xbar_out
export VERILOG_TOP_PARAMS = NUM_SRC 5
# 2,528 port bits need a die perimeter of 243 um, against 199 um at 30%
PBL_UTILIZATION          := 16
else ifeq ($(PBL_UNIT),xbar_voq)
export DESIGN_NAME        = pbl_xbar_voq
export VERILOG_TOP_PARAMS = NUM_DST 5 DEPTH 64
else ifeq ($(PBL_UNIT),xbar_alloc)
export DESIGN_NAME        = pbl_xbar_alloc
export VERILOG_TOP_PARAMS = NUM_IN 4 NUM_OUT 5
else ifeq ($(PBL_UNIT),xbar_dst)
export DESIGN_NAME        = pbl_xbar_dst
endif

# System ports, reconfiguration and the L2 engines that sit inside a slice
# sub-unit (maintenance in l2_tag, atomics in l2_data_bank) or behind it
# (system engine in variant I)
ifeq ($(PBL_UNIT),reconfig)
export DESIGN_NAME        = pbl_reconfig
export VERILOG_TOP_PARAMS = VARIANT VARIANT_$(PBL_VARIANT) NUM_SM 4 NUM_SLICE 4
else ifeq ($(PBL_UNIT),sys_d)
export DESIGN_NAME        = pbl_sys_d
else ifeq ($(PBL_UNIT),sys_i)
export DESIGN_NAME        = pbl_sys_i
export VERILOG_TOP_PARAMS = NUM_SLICE 4
# 3,542 port bits need a die perimeter of 340 um, against 232 um at 30%
PBL_UTILIZATION          := 11
else ifeq ($(PBL_UNIT),l2_sys)
export DESIGN_NAME        = pbl_l2_sys
# The R data of the system port is written to the return-data macro straight
# from the port, and with BUFx2 alone hold missed by 18.7 ps after global
# routing, and with the hold cells and 10 ps of margin by 8.7 ps
PBL_HOLD_CELLS           := 1
PBL_HOLD_MARGIN          := 30
else ifeq ($(PBL_UNIT),l2_maint)
export DESIGN_NAME        = pbl_l2_maint
export VERILOG_TOP_PARAMS = SLICE_SETS 64
else ifeq ($(PBL_UNIT),l2_atomic)
export DESIGN_NAME        = pbl_l2_atomic
endif

# L1 sub-units
ifeq ($(PBL_UNIT),l1_pipe)
export DESIGN_NAME        = pbl_l1_pipe
# about 7,300 port bits need a die perimeter of about 710 um, and global
# placement did not converge at 20%. At 12% and a density of 0.60 global
# placement missed its routability target and global routing had not
# converged after 12 of 30 congestion passes, so the cells are spread over
# the die at 0.18.
PBL_UTILIZATION          := 12
PBL_PLACE_DENSITY        := 0.18
else ifeq ($(PBL_UNIT),l1_lines)
export DESIGN_NAME        = pbl_l1_lines
else ifeq ($(PBL_UNIT),l1_data)
export DESIGN_NAME        = pbl_l1_data
else ifeq ($(PBL_UNIT),l1_mshr)
export DESIGN_NAME        = pbl_l1_mshr
# The fill buffer macros take their write data from the fill port, and with
# BUFx2 alone hold missed by 2.3 ps after global routing. With the hold
# cells and 10 ps of margin the routed build still missed hold by 8.1 ps at
# the fast corner, from i_fill_idx to a fill macro's write address.
PBL_HOLD_CELLS           := 1
PBL_HOLD_MARGIN          := 30
else ifeq ($(PBL_UNIT),l1_out)
export DESIGN_NAME        = pbl_l1_out
# The slot data macros take 1,152 write data bits from the port, and detailed
# placement could not place all the BUFx2 hold buffers that they needed
PBL_HOLD_CELLS           := 1
# With a halo of 2 um global routing overflowed (1,088 overflows, 22% of the
# layers used) between the 18 slot data macros. They take the platform's halo
# of 10 um, which needs the die of 15%.
PBL_UTILIZATION          := 15
else ifeq ($(PBL_UNIT),l1_fence)
export DESIGN_NAME        = pbl_l1_fence
export VERILOG_TOP_PARAMS = VARIANT VARIANT_$(PBL_VARIANT) NUM_SLICE 4
else ifeq ($(PBL_UNIT),l1_rsp)
export DESIGN_NAME        = pbl_l1_rsp
# 6,286 port bits need a die perimeter of 603 um, against 534 um at 30%.
# At 20% global routing overflowed on M6 above the pin rows at the edges.
PBL_UTILIZATION          := 14
# The response macros take 1,024 write data bits from the port, and detailed
# placement could not place all of the 8,476 BUFx2 hold buffers.
PBL_HOLD_CELLS           := 1
endif

export DESIGN_NICKNAME = pbl_$(PBL_UNIT)_$(PBL_VARIANT)

# -----------------------------------------------------------------------------
# Sources
# -----------------------------------------------------------------------------
# Packages go first because slang reads every file in one pass.
PBL_PACKAGES := $(addprefix $(PBL_ROOT)/rtl/, \
                  common/pbl_pkg.sv l1/pbl_l1_pkg.sv l2/pbl_l2_tag_pkg.sv l2/pbl_l2_data_pkg.sv \
                  sys/pbl_sys_d_pkg.sv top/pbl_reconfig_pkg.sv)
PBL_MODULES  := $(filter-out $(PBL_PACKAGES), \
                  $(wildcard $(addprefix $(PBL_ROOT)/rtl/,common/*.sv l1/*.sv l2/*.sv xbar/*.sv sys/*.sv)) \
                  $(addprefix $(PBL_ROOT)/rtl/top/,pbl_regs.sv pbl_reconfig.sv pbl_reconfig_check.sv))

export VERILOG_FILES      = $(PBL_PACKAGES) $(PBL_MODULES)
export VERILOG_DEFINES    = -D PBL_MACROS
export SDC_FILE           = $(PBL_ROOT)/syn/constraint.sdc
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE    :=

# -----------------------------------------------------------------------------
# Macros
# -----------------------------------------------------------------------------
export ADDITIONAL_LEFS  = $(wildcard $(ASAP7)/lef/fakeram7_*.lef) \
                          $(wildcard $(ASAP7)/lef/fakeregfile_*.lef)
export ADDITIONAL_LIBS  = $(wildcard $(ASAP7)/lib/NLDM/fakeram7_*.lib) \
                          $(wildcard $(ASAP7)/lib/NLDM/fakeregfile_*.lib)
# The fakeram7 macros keep the platform's halo. A halo of 2 um let macro
# placement stack them with row slivers in between, whose M2 rails the power
# grid could not reach (PDN-0179). In l1_pipe-D the tag and slot macros were
# lined up along two die edges with 4 um channels, in which global routing
# overflowed, and in l1_out-D and l1_rsp-D global routing overflowed between
# the macros.
ifneq ($(filter l1 l1_pipe l1_out l1_rsp l1_data l2_slice l2_data_bank,$(PBL_UNIT)),)
export MACRO_PLACE_HALO = 10 10
else
export MACRO_PLACE_HALO = 2 2
endif
export GDS_ALLOW_EMPTY  = fake.*

# -----------------------------------------------------------------------------
# Corners and floorplan
# -----------------------------------------------------------------------------
export CORNER           = WC
export CORNERS          = WC BC
export WC_LIB_FILES     = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES     = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
# Hold is repaired with 10 ps to spare, because a repair to zero left
# port-to-flop paths a fraction of a picosecond short at the fast corner
export HOLD_SLACK_MARGIN = $(or $(PBL_HOLD_MARGIN),10)
# Every input of a fakeram7 macro needs 50 ps of hold. Where the write data
# comes straight from the ports, hold repair needs more buffers than the
# flow's limit of 20% of the cells, so the repair after clock tree synthesis
# is run with a limit of 100% (RSZ-0060 in l2_inq_store-D after 942 buffers
# and in l1_out-D after 3,389).
export SKIP_CTS_REPAIR_TIMING  = 1
export POST_CTS_TCL            = $(PBL_ROOT)/syn/cts_repair.tcl
export PBL_HOLD_BUFFER_PERCENT = 100
# The platform keeps its hold buffers (HB1xp67 to HB4xp67) out of use with the
# other small cells. A HB4xp67 adds about 35 ps at the fast corner against
# 13 ps for a BUFx2, so a unit whose macros take wide write data from the ports
# sets PBL_HOLD_CELLS and repairs hold with them first.
export PBL_HOLD_CELLS := $(if $(PBL_HOLD_CELLS),HB1xp67_ASAP7_75t_R HB2xp67_ASAP7_75t_R \
                           HB3xp67_ASAP7_75t_R HB4xp67_ASAP7_75t_R)
# A unit with more port bits than pin positions on the edge of a 30% die sets
# its own lower utilization, which widens the die for its pins.
export CORE_UTILIZATION = $(or $(PBL_UTILIZATION),30)
export PLACE_DENSITY    = $(or $(PBL_PLACE_DENSITY),0.60)
