# commands of the team's own tools; everything else in the Makefile is tool-neutral
TOOLS_DIR := $(dir $(lastword $(MAKEFILE_LIST)))
SIM_CMD := $(TOOLS_DIR)sim
ELAB_CMD := $(TOOLS_DIR)elab
SYNTH_CMD := $(TOOLS_DIR)synth
PNR_CMD := $(TOOLS_DIR)pnr
PNR_TABLE_CMD := $(TOOLS_DIR)pnr_table
GATE_CMD := $(TOOLS_DIR)gate
