# Tool commands for the Makefile

TOOLS_DIR := $(patsubst %/,%,$(dir $(lastword $(MAKEFILE_LIST))))

# simulation
SIM := $(TOOLS_DIR)/sim
SIM_NAME := poppy

# elaboration checks with the chip rules
ELAB := $(TOOLS_DIR)/elab

# synthesis and timing at full size
SYNTH := $(TOOLS_DIR)/synth
SYNTH_THREADS ?= $(shell nproc)

# tool versions, for tools/README.rst
TOOL_VERSIONS := gatesyn --version; laypnr -version; poppy --version; eqcheck --version

# layout of the reduced build, its checks and equivalence
PNR := $(TOOLS_DIR)/pnr
PNR_CORES ?= $(shell nproc)

# gate-level checks of the reduced build's synthesized netlist
NETLIST := $(TOOLS_DIR)/netlist
NETLIST_THREADS ?= 4
