# Maribo-NVMe flow configuration

MBO_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# Select the build, or one unit of it with its parameters
MBO_BUILD ?= pf
MBO_UNIT ?=
MBO_UNIT_PARAMS ?=

include $(MBO_ROOT)/syn/units.mk

export PLATFORM = asap7
ifeq ($(MBO_UNIT),)
export DESIGN_NAME = mbo_nvme_$(MBO_BUILD)
else
export DESIGN_NAME        = $(mbo_unit_$(MBO_UNIT)_module)
export VERILOG_TOP_PARAMS = $(MBO_UNIT_PARAMS)
endif

# Expand a file list, following -F lists relative to their own folder
mbo_file_list = $(foreach entry,$(shell sed -e 's|//.*||' -e 's|^-F[[:space:]]*|-F:|' $(1)),$(if $(filter -F:%,$(entry)),$(call mbo_file_list,$(abspath $(dir $(1))$(entry:-F:%=%))),$(abspath $(dir $(1))$(entry))))

# Keep the macro simulation models out, because the macros are black boxes
export VERILOG_FILES := $(filter-out $(MBO_ROOT)/rtl/common/asap7/%,$(call mbo_file_list,$(MBO_ROOT)/rtl/top/mbo_nvme_$(MBO_BUILD).f))
export SDC_FILE      = $(MBO_ROOT)/syn/constraints.sdc

export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS         = -noabc

# Macros behind the RAM wrappers
# Add a shape here when a wrapper starts to use it, because the front end
# stops on a macro that has no Liberty view.
MBO_MACROS = fakeram7_256x256 fakeram7_64x25 fakeram7_64x256 fakeram_256x128 \
             fakeregfile_128x64 fakeregfile_32x46 fakeregfile_64x64

export ADDITIONAL_LEFS = $(foreach macro,$(MBO_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export ADDITIONAL_LIBS = $(foreach macro,$(MBO_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)

# Corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Leave the adder map empty so that the flow extracts no full-adder chains
# and the generic techmap builds every carry as a Brent-Kung prefix tree
export ADDER_MAP_FILE =

# Floorplan
export CORE_UTILIZATION = 30
export MACRO_PLACE_HALO = 2 2

# The fakeram and fakeregfile macros have no layout
export GDS_ALLOW_EMPTY = fake.*

# Layout of one unit
ifneq ($(MBO_UNIT),)
export PLACE_DENSITY     = 0.55
export TNS_END_PERCENT   = 100
export HOLD_SLACK_MARGIN = 10
endif

# Held-command piece, error merge and fetcher
# The held piece's inputs feed the write data of its 13 macros almost directly,
# and the macros need 50 ps of hold. The 100 ps port budget then takes about
# four hold buffers on each of about 570 data pins, more than the 20% buffer
# limit of the flow's repair after clock tree synthesis allows. The error
# merge's eleven record inputs reach their hold registers the same way. The
# fetcher and the read mover pass their read data through one register into
# their buffer macros, and the tag piece its command entries into the write
# registers of every bank group. The host port's bus master enables reach the
# grant registers of both channels the same way. Run that repair from a hook with a higher
# limit, and take a smaller core to shorten the clock tree.
ifneq ($(filter $(MBO_UNIT),cmd_parse_held err_merge sq_fetch rd_mover cmd_parse_tags host_port),)
export CORE_UTILIZATION        = 40
export SKIP_CTS_REPAIR_TIMING  = 1
export POST_CTS_TCL            = $(MBO_ROOT)/syn/cts_repair.tcl
export MBO_HOLD_BUFFER_PERCENT = 50
endif

# Fetcher
# With the hook alone its BC hold after routing ended 0.2 ps short, on the R
# beat register into the admin buffer macro, so repair hold with a wider
# margin. Its parser ready to entry path, from an input to an output, ended
# 0.8 ps short after the repair at global routing, so repair setup there
# with a margin too.
ifeq ($(MBO_UNIT),sq_fetch)
export HOLD_SLACK_MARGIN  = 25
export SETUP_SLACK_MARGIN = 20
endif

# Tag piece
# Its 100 macros leave slivers of rows between them, where the hold buffers
# of the hook and the buffers of the repair after global routing could not be
# placed in a core of 40% or with the common halo. Take a larger core and
# widen the channels around the macros.
ifeq ($(MBO_UNIT),cmd_parse_tags)
export CORE_UTILIZATION = 25
export MACRO_PLACE_HALO = 3 3
endif

# Realigner piece
# Its 64 ring macros sit close together in a core of 30%, and the global
# router could not clear the overflow between their pins. Give it a larger
# core and wider channels around the macros.
ifeq ($(MBO_UNIT),wr_mover_align)
export CORE_UTILIZATION = 20
export MACRO_PLACE_HALO = 5 5
endif

# Queue contexts
# Their input ports reach about 4,000 flops and the CQ and SQ context macros
# over a deep clock tree, so the 100 ps port hold budget asks for hold buffers
# on paths that are also long for setup. Take a smaller core to shorten the
# clock tree and the hold repair.
ifeq ($(MBO_UNIT),qctx)
export CORE_UTILIZATION = 40
endif

# Function arbiter
# Its room and limit outputs come from a deep select after the grant
# registers, and in a core of 30% the clock tree latency left them 55 ps
# short of the output budget. Take a smaller core to shorten the tree.
ifeq ($(MBO_UNIT),fn_arb)
export CORE_UTILIZATION = 40
endif

# Write request and context pieces
# Their 5,315 and 5,611 ports need a longer die edge than a core of 30%
# utilization gives, so take larger cores for them.
ifeq ($(MBO_UNIT),wr_mover_req)
export CORE_UTILIZATION = 22
endif
ifeq ($(MBO_UNIT),wr_mover_ctx)
export CORE_UTILIZATION = 25
endif

# The context piece's global route ends with an overflow of about 150 in a
# small patch where the D2H data crosses to the ring write data, and the
# incremental route after the repair then stops on it. Its use is 23% over
# the whole core, so cut the layer capacities by 12% rather than 25% to give
# the patch room, and let the first route go on with any overflow left.
ifeq ($(MBO_UNIT),wr_mover_ctx)
export GLOBAL_ROUTE_ARGS        = -congestion_iterations 30 -congestion_report_iter_step 5 -verbose -allow_congestion
export PRE_GLOBAL_ROUTE_TCL     = $(MBO_ROOT)/syn/grt_layers.tcl
export MBO_GRT_LAYER_ADJUSTMENT = 0.12
endif
