# Team tool commands, included by the top-level Makefile


TOOLS_DIR := tools
JOBS ?= $(shell nproc)

TEST_RUNNER := $(TOOLS_DIR)/run_tests.py
ELAB_RUNNER := $(TOOLS_DIR)/elab.sh
SYNTH_RUNNER := $(TOOLS_DIR)/synth_unit.sh
SYNTH_TOP_RUNNER := $(TOOLS_DIR)/synth.sh
GLS_RUNNER := $(TOOLS_DIR)/gls.sh
PNR_RUNNER := $(TOOLS_DIR)/pnr.sh
EQ_RUNNER := $(TOOLS_DIR)/eqcheck.sh
