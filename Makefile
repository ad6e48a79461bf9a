# Apeldoorn-DSSS build and test entry points
SHELL     := /bin/bash
BUILD     ?= build
JOBS      ?= $(shell nproc)
VERILATOR ?= verilator
export FLOW_HOME ?= /opt/orfs/flow
TOP       := apd_top
RTL_F     := rtl/apd.f

.PHONY: all lint test elab tb run clean

all: lint test elab

# LINT
lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -f $(RTL_F) -f rtl/macro_models/macro_models.f
	slang --top $(TOP) -f $(RTL_F) -f rtl/macro_models/macro_models.f

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# TESTS
test:
	dv/run_tests.sh $(BUILD)

# ONE TESTBENCH
ifdef TB
include dv/tb/$(TB)/build.mk
SIM_F    := $(if $(filter rtl/apd.f,$(FLIST)),,rtl/common/common.f) rtl/macro_models/macro_models.f
TB_DIR   := $(BUILD)/$(TB)
TB_BIN   := $(TB_DIR)/Vtb
TB_SRCS  := $(shell cat $(SIM_F) $(FLIST) rtl/*/*.f 2>/dev/null | grep -v '^-') $(wildcard dv/checkers/*.sv) $(CPP) \
            $(wildcard dv/tb/$(TB)/*) $(wildcard dv/harness/*) $(wildcard dv/models/*)
VFLAGS   := --cc --exe --build -j $(JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
            --x-assign unique --x-initial unique -O3 --top-module $(TOP) \
            -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/harness -I$(CURDIR)/dv/models -I$(CURDIR)/dv/tb/$(TB)" \
            $(TB_VFLAGS)

tb: $(TB_BIN)

$(TB_BIN): $(TB_SRCS)
	mkdir -p $(TB_DIR)
	$(VERILATOR) $(VFLAGS) --Mdir $(TB_DIR)/obj -o $(abspath $(TB_BIN)) \
	  $(addprefix -f ,$(SIM_F) $(FLIST)) $(wildcard dv/checkers/*.sv) $(TB_SV) $(abspath $(CPP)) \
	  > $(TB_DIR)/build.log 2>&1 || { tail -40 $(TB_DIR)/build.log; exit 1; }

run: $(TB_BIN)
	dv/run_tests.sh $(BUILD) $(TB) $(TEST)
endif

clean:
	rm -rf $(BUILD)
