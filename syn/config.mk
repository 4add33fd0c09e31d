# OpenROAD flow configuration of Memmingen-CICQ

export PLATFORM = asap7
export DESIGN_NAME ?= mcq_top
export MCQ_NUM_PORTS ?= 32
export DESIGN_NICKNAME = mcq_$(MCQ_NUM_PORTS)
export FLOW_VARIANT = $(DESIGN_NAME)

# Sources
MCQ_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)
MCQ_FILE_LISTS := $(shell sed -n 's/^-f //p' $(MCQ_ROOT)/rtl/mcq.f)
export VERILOG_FILES = $(addprefix $(MCQ_ROOT)/,$(shell grep -hv '^[-+]' $(addprefix $(MCQ_ROOT)/,$(MCQ_FILE_LISTS))))
export VERILOG_INCLUDE_DIRS = $(MCQ_ROOT)/rtl/include
export VERILOG_DEFINES = -D MCQ_RAM_MACROS -D MCQ_NUM_PORTS=$(MCQ_NUM_PORTS)
export SDC_FILE = $(MCQ_ROOT)/syn/constraint.sdc

# Synthesis
export SYNTH_HDL_FRONTEND = slang
export SYNTH_ARGS = -noabc

# Units are synthesized one at a time, each with the other units as black
# boxes, so that a unit placed many times is synthesized once.
MCQ_UNITS = mcq_top mcq_column mcq_port mcq_xpoint mcq_osched mcq_colread \
	mcq_ingress mcq_credit mcq_cfg mcq_contain mcq_stats
export SYNTH_BLACKBOXES = $(filter-out $(DESIGN_NAME),$(MCQ_UNITS))
export VERILOG_TOP_PARAMS = $(if $(shell grep -l 'parameter NUM_PORTS' $(MCQ_ROOT)/rtl/*/$(DESIGN_NAME).v),NUM_PORTS $(MCQ_NUM_PORTS))

# Map every unit for the core clock, the faster of the two
export ABC_CLOCK_PERIOD_IN_PS = 2222
export ADDER_MAP_FILE =

# Crosspoint RAM macros
# The macro Liberty file has one corner and serves both.
MCQ_MACROS = fakeregfile_128x64
export ADDITIONAL_LEFS = $(foreach m,$(MCQ_MACROS),$(PLATFORM_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(MCQ_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(m).lib)
export GDS_ALLOW_EMPTY = fake.*

# Corners
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Floorplan
export MACRO_PLACE_HALO = 2 2
MCQ_MACRO_TCL_mcq_xpoint = $(MCQ_ROOT)/syn/pnr_macros_xpoint.tcl
export MACRO_PLACEMENT_TCL = $(MCQ_MACRO_TCL_$(DESIGN_NAME))

# Core area per unit, as a share of the core taken by cells and macros
MCQ_UTILIZATION_mcq_xpoint = 40
# The read tree and the ingress broadcast are wide muxes and register banks
# whose pins crowd M2, and detailed route did not converge at the default.
MCQ_UTILIZATION_mcq_colread = 35
MCQ_UTILIZATION_mcq_ingress = 40
export CORE_UTILIZATION = $(or $(MCQ_UTILIZATION_$(DESIGN_NAME)),50)
export PLACE_DENSITY_LB_ADDON = 0.10

# Timing repair
# Hold is repaired to a small margin at the fast corner so that the routed
# parasitics do not push a path back below zero.
export HOLD_SLACK_MARGIN = 20
MCQ_REPAIR_TCL_mcq_xpoint = $(MCQ_ROOT)/syn/pnr_repair.tcl
export PRE_CTS_TCL = $(MCQ_REPAIR_TCL_$(DESIGN_NAME))
export PRE_GLOBAL_ROUTE_TCL = $(MCQ_REPAIR_TCL_$(DESIGN_NAME))
