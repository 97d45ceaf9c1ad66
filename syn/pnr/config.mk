# One unit of the design, synthesized beforehand, through the stock flow at
# ASAP7. The calling make names the unit and its netlist.
PNR_CONFIG_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))

export PLATFORM        = asap7
export DESIGN_NAME     = $(PNR_UNIT)
export DESIGN_NICKNAME = $(PNR_UNIT)

export SYNTH_NETLIST_FILES = $(PNR_NETLIST)
export SDC_FILE            = $(PNR_CONFIG_DIR)../pd_top.sdc

# corners
export CORNER    = WC
export CORNERS   = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# floorplan
# A unit whose ports need more edge than the utilization floorplan gives
# has a square die of its own, in um. The register block's 7,014 ports need
# a perimeter of about 673 um, where 40 percent utilization gives 327 um.
PNR_DIE_AREA_pd_regs  = 0 0 200 200
PNR_CORE_AREA_pd_regs = 2 2 198 198
PNR_DIE_AREA_pd_regs_default  = $(PNR_DIE_AREA_pd_regs)
PNR_CORE_AREA_pd_regs_default = $(PNR_CORE_AREA_pd_regs)

# Macros take 89,000 of the trace buffer's 94,000 um2 after synthesis, and
# its 32 macros are placed by script on a die fitted around them.
PNR_DIE_AREA_pd_trace_buffer_default  = 0 0 378 394
PNR_CORE_AREA_pd_trace_buffer_default = 2 2 376 392
PNR_MACROS_pd_trace_buffer_default    = $(PNR_CONFIG_DIR)pd_trace_buffer_default_macros.tcl

# Settings of the trigger unit's second layout. Its first layout, on the stock
# settings with its inputs on the ports, lost about 20 ps of setup slack
# between the repair on global routes and the routed result, so the repairs
# aim that far past zero. The port buffers were left out because the wrapper
# registers the inputs, but without them the outputs lost their slew limit,
# and the run did worse than the first.
PNR_SETUP_SLACK_MARGIN_pd_trigger_default = 20
PNR_DONT_BUFFER_PORTS_pd_trigger_default  = 1

# The trigger unit's layout under the clock margins missed setup at WC by
# 537.4 ps in the sequencer, from its next-state flags into the table's result
# register, and hold at BC by 0.1 ps. Its repairs aim 20 ps past zero for
# setup and 10 ps for hold, which meets hold and leaves setup at -391.7 ps.
PNR_SETUP_SLACK_MARGIN_pd_trigger = 20
PNR_HOLD_SLACK_MARGIN_pd_trigger  = 10

# The codec's first layout missed setup at WC by 23 ps on its held-run path
# between registers, so its repairs aim 30 ps past zero.
PNR_SETUP_SLACK_MARGIN_pd_codec = 30

# The packer's first layout under the clock uncertainty missed setup at WC by
# 23.7 ps from its record inputs, on paths that hold repair had padded for
# the early side of the same inputs. Its repairs keep 30 ps of setup slack.
PNR_SETUP_SLACK_MARGIN_pd_packer_default = 30

# The side queue's inputs are padded for hold the same way. Its layout before
# the wait FIFO missed setup at WC by 32.8 ps from viol_i into a violation
# queue's bank FIFO, and with the wait FIFO and the repairs aimed 30 ps past
# zero by 7.5 ps, so they aim 60 ps past zero.
PNR_SETUP_SLACK_MARGIN_pd_side_queue_default = 60

# The reduced checker's layout under the clock margins missed the recovery
# check of rst_ni into the margin minima by 19.9 ps at WC, with every path
# between registers met, so its repairs aim 30 ps past zero.
PNR_SETUP_SLACK_MARGIN_pd_checker_reduced = 30

# With the stamp line for postponement reports, that layout missed hold at BC
# by 5.1 ps between two registers of the timing settings, with a clock skew of
# 17 ps between them, so its hold repair aims 10 ps past zero.
PNR_HOLD_SLACK_MARGIN_pd_checker_reduced = 10

ifneq ($(PNR_DIE_AREA_$(PNR_UNIT)),)
export DIE_AREA  = $(PNR_DIE_AREA_$(PNR_UNIT))
export CORE_AREA = $(PNR_CORE_AREA_$(PNR_UNIT))
else
export CORE_UTILIZATION ?= 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2
endif
export PLACE_DENSITY ?= 0.60

# placement and timing repair
ifneq ($(PNR_SETUP_SLACK_MARGIN_$(PNR_UNIT)),)
export SETUP_SLACK_MARGIN = $(PNR_SETUP_SLACK_MARGIN_$(PNR_UNIT))
endif
ifneq ($(PNR_HOLD_SLACK_MARGIN_$(PNR_UNIT)),)
export HOLD_SLACK_MARGIN = $(PNR_HOLD_SLACK_MARGIN_$(PNR_UNIT))
endif
ifneq ($(PNR_DONT_BUFFER_PORTS_$(PNR_UNIT)),)
export DONT_BUFFER_PORTS = $(PNR_DONT_BUFFER_PORTS_$(PNR_UNIT))
endif

# SRAM macros of the RAM wrapper, read by every unit and placed where the
# netlist has them
export ADDITIONAL_LEFS  = $(PLATFORM_DIR)/lef/fakeram7_256x256.lef $(PLATFORM_DIR)/lef/fakeram7_64x256.lef
export ADDITIONAL_LIBS  = $(PLATFORM_DIR)/lib/NLDM/fakeram7_256x256.lib $(PLATFORM_DIR)/lib/NLDM/fakeram7_64x256.lib
export MACRO_PLACE_HALO = 2 2
export GDS_ALLOW_EMPTY  = fake.*
ifneq ($(PNR_MACROS_$(PNR_UNIT)),)
export MACRO_PLACEMENT_TCL = $(PNR_MACROS_$(PNR_UNIT))
endif
