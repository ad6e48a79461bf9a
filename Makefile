# Apeldoorn-DSSS build and test entry points
SHELL     := /bin/bash
BUILD     ?= build
JOBS      ?= $(shell nproc)
VERILATOR ?= verilator
export FLOW_HOME ?= /opt/orfs/flow
TOP       := apd_top
RTL_F     := rtl/apd.f

.PHONY: all lint test elab formal synth netlist_test pnr pnr_sta tb run mutants release coverage clean

all: lint test elab

# LINT
# The layout wrapper of the supervisor and host interface is checked on its own as well.
SUPHOST := apd_suphost
lint:
	$(VERILATOR) --lint-only -Wall --top-module $(TOP) rtl/lint/waivers.vlt -f $(RTL_F) -f rtl/macro_models/macro_models.f
	slang --top $(TOP) -f $(RTL_F) -f rtl/macro_models/macro_models.f
	$(VERILATOR) --lint-only -Wall --top-module $(SUPHOST) rtl/lint/waivers.vlt rtl/lint/suphost.vlt -f $(RTL_F) syn/$(SUPHOST).sv
	slang --top $(SUPHOST) -f $(RTL_F) syn/$(SUPHOST).sv

# ELABORATION
elab:
	mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# SYNTHESIS AND TIMING (OpenROAD flow, ASAP7, outside the repository tree)
SYNTH_DIR ?= $(abspath $(BUILD))/synth
synth:
	mkdir -p $(SYNTH_DIR)
	syn/flist.sh $(RTL_F) > $(SYNTH_DIR)/synth_files.txt
	$(MAKE) -C $(SYNTH_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  APD_ROOT=$(CURDIR) APD_BUILD=$(SYNTH_DIR) NUM_CORES=$(JOBS) WORK_HOME=$(SYNTH_DIR) synth
	SYNTH_DIR=$(SYNTH_DIR) APD_ROOT=$(CURDIR) sta -exit syn/sta.tcl | tee $(SYNTH_DIR)/timing.rpt
	python3 syn/report.py $(SYNTH_DIR)

# LAYOUT (one unit per run, e.g. make pnr UNIT=carrier; the flow runs in PNR_DIR)
UNIT       ?= frontend
PNR_DIR    ?= $(abspath $(BUILD))/pnr/$(UNIT)
PNR_PARAMS ?=
PNR_FLOW   := $(MAKE) -C $(PNR_DIR) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
              APD_ROOT=$(CURDIR) APD_BUILD=$(PNR_DIR) APD_UNIT=$(UNIT) APD_PARAMS="$(PNR_PARAMS)" \
              NUM_CORES=$(JOBS) WORK_HOME=$(PNR_DIR)
pnr:
	mkdir -p $(PNR_DIR)
	{ syn/flist.sh $(RTL_F); realpath syn/apd_suphost.sv; } > $(PNR_DIR)/synth_files.txt
	$(PNR_FLOW) finish
	$(MAKE) pnr_sta

# Times a routed unit in PNR_DIR again with the present syn/constraints.sdc and checks it
pnr_sta:
	$(PNR_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/pnr_sta.tcl RUN_LOG_NAME_STEM=7_apd_sta
	python3 syn/pnr_report.py $(PNR_DIR) $(UNIT)

# TESTS
test:
	dv/run_tests.sh $(BUILD)

# COVERAGE (line and branch coverage of rtl/ and the cover points, tests in dv/coverage/tests.txt)
coverage:
	JOBS=$(JOBS) dv/coverage/run.sh $(BUILD)/coverage

# RELEASE RUNS (dv/tb/*/release.txt, too long for the per-landing CI, then the netlist check)
release:
	TEST_LIST=release.txt TEST_TIME_LIMIT=14400 dv/run_tests.sh $(BUILD)/release
	$(MAKE) synth
	$(MAKE) netlist_test

# GATE-LEVEL SIMULATION (the netlist of make synth)
# Icarus checks with the platform's cell models that the netlist leaves reset with known outputs.
# Verilator then runs the netlist.txt tests of the top benches on the netlist flattened over the
# Liberty cell functions. They take two jobs, so that only one netlist model builds at a time,
# since the Verilator front end alone takes 8.5 GB on the whole top.
NETLIST_DIR  ?= $(abspath $(BUILD))/netlist
SYNTH_NETLIST = $(SYNTH_DIR)/results/asap7/apd_top/base/1_2_yosys.v
CELL_MODELS   = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
netlist_test:
	test -f $(SYNTH_NETLIST) || { echo "no netlist at $(SYNTH_NETLIST), run make synth first"; exit 1; }
	mkdir -p $(NETLIST_DIR)
	iverilog -g2012 -o $(NETLIST_DIR)/reset_x.vvp -s apd_tb_reset_x dv/tb/netlist/apd_tb_reset_x.sv \
	  $(SYNTH_NETLIST) $(CELL_MODELS) $(shell syn/flist.sh rtl/macro_models/macro_models.f) \
	  > $(NETLIST_DIR)/iverilog.log 2>&1 || { tail -20 $(NETLIST_DIR)/iverilog.log; exit 1; }
	vvp -n $(NETLIST_DIR)/reset_x.vvp | tee $(NETLIST_DIR)/reset_x.log
	grep -xE 'PASS|FAIL' $(NETLIST_DIR)/reset_x.log | tail -1 | grep -qx PASS
	SYNTH_NETLIST=$(SYNTH_NETLIST) NETLIST_DIR=$(NETLIST_DIR) \
	  yosys -q -l $(NETLIST_DIR)/yosys.log -c syn/netlist.tcl
	NETLIST=$(NETLIST_DIR)/apd_top_flat.v TEST_LIST=netlist.txt TEST_TIME_LIMIT=14400 JOBS=2 \
	  dv/run_tests.sh $(NETLIST_DIR)

# FORMAL (SymbiYosys, every task of every dv/formal/*.sby except bmc, which prove covers)
formal:
	rm -rf $(BUILD)/formal
	mkdir -p $(BUILD)/formal
	for job in dv/formal/*.sby; do \
	  name=$$(basename $$job .sby); \
	  for task in $$(sby --dumptasks $$job | grep -vx bmc); do \
	    sby -f -d $(BUILD)/formal/$${name}_$$task $$job $$task || exit 1; \
	  done; \
	done

# MUTANTS (optionally MUTANT_UNITS="acq codegen")
mutants:
	MUTANT_BUILD=$(BUILD)/mutants JOBS=$(JOBS) dv/mutants/run.sh $(MUTANT_UNITS)

# ONE TESTBENCH
ifdef TB
include dv/tb/$(TB)/build.mk
# Every unit package is compiled into every testbench, because bound checkers may use them, and
# so is the layout wrapper, which a checker bound into apd_top compares with the top's own units.
# A netlist build (NETLIST set) takes the flattened netlist and the macro models instead, and has
# no checkers, since the modules that they bind to are flattened away.
UNIT_FS  := $(filter-out rtl/common/common.f rtl/macro_models/macro_models.f,$(wildcard rtl/*/*.f))
ifdef NETLIST
TB_FILES := $(NETLIST) $(shell syn/flist.sh rtl/macro_models/macro_models.f)
CHECKERS :=
else
TB_FILES := $(shell { syn/flist.sh rtl/common/common.f; \
              for f in $(UNIT_FS); do syn/flist.sh $$f | grep '_pkg\.sv$$'; done; \
              for f in $(FLIST); do syn/flist.sh $$f; done; \
              syn/flist.sh rtl/macro_models/macro_models.f; \
              realpath syn/apd_suphost.sv; } | awk '!seen[$$0]++')
CHECKERS := $(wildcard dv/checkers/*.sv)
endif
TB_DIR   := $(BUILD)/$(TB)
TB_BIN   := $(TB_DIR)/Vtb
TB_SRCS  := $(TB_FILES) rtl/apd.f $(wildcard rtl/*/*.f) $(CHECKERS) $(CPP) \
            $(wildcard dv/tb/$(TB)/*) $(wildcard dv/harness/*) $(wildcard dv/models/*)
VFLAGS   := --cc --exe --build -j $(JOBS) --assert -Wno-fatal -Wno-lint -Wno-style \
            --x-assign unique --x-initial unique -O3 --top-module $(TOP) \
            -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/harness -I$(CURDIR)/dv/models -I$(CURDIR)/dv/tb/$(TB)" \
            $(TB_VFLAGS)

tb: $(TB_BIN)

$(TB_BIN): $(TB_SRCS)
	mkdir -p $(TB_DIR)
	$(VERILATOR) $(VFLAGS) --Mdir $(TB_DIR)/obj -o $(abspath $(TB_BIN)) \
	  $(TB_FILES) $(CHECKERS) $(TB_SV) $(abspath $(CPP)) \
	  > $(TB_DIR)/build.log 2>&1 || { tail -40 $(TB_DIR)/build.log; exit 1; }

run: $(TB_BIN)
	dv/run_tests.sh $(BUILD) $(TB) $(TEST)
endif

clean:
	rm -rf $(BUILD)
