# Pallet-ROC build and test entry points.

SHELL      := /bin/bash
BUILD      ?= build
RTL_F      := rtl/plt.f
RTL        := $(shell cat $(RTL_F))
VERILATOR  ?= verilator
VJOBS      ?= 0
VFLAGS     := --binary -j $(VJOBS) --assert --timing -Wno-fatal --x-assign unique --x-initial unique \
              -Irtl -Idv -O2 --error-limit 20
SIMFLAGS   := +verilator+rand+reset+2 +verilator+seed+7
UNITS      := $(notdir $(wildcard dv/unit/*))
VENV       := $(abspath $(BUILD))/venv
PYTHON     := $(VENV)/bin/python

.PHONY: all lint test elab unit top clean synth pnr mutants formal $(addprefix unit-,$(UNITS)) $(addprefix top-,$(TOP_TESTS))

all: lint elab test

# PYTHON CHECKERS
$(PYTHON):
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install -q reedsolo galois

# LINT
# slang waivers: loop indices are int while sizes are int unsigned, which the sign warnings flag in
# every generate loop; unused_* sinks collect inputs a module ignores on purpose, as Verilator asks.
SLANG_WAIVERS := -Wno-sign-compare -Wno-arith-op-mismatch -Wno-sign-conversion -Wno-unused-but-set-variable

lint:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint.vlt $(RTL) --top-module plt_top
	slang --top plt_top -Irtl -Weverything -Werror $(SLANG_WAIVERS) $(RTL)

# ELABORATION
elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/yosys.log -s syn/elab.ys

# UNIT TESTS
unit: $(addprefix unit-,$(UNITS))

$(addprefix unit-,$(UNITS)): unit-%: $(PYTHON)
	@mkdir -p $(BUILD)/unit/$*
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/unit/$* -o sim --top-module tb_$* \
	  -f dv/unit/$*/files.f $(wildcard dv/unit/$*/*.sv)
	cd $(BUILD)/unit/$* && PATH=$(VENV)/bin:$$PATH ./sim $(SIMFLAGS) +src=$(CURDIR)/dv/unit/$*

# TOP-LEVEL TESTS
# A line of dv/top/tests.txt is "name plusargs". A line that also carries "# known:" is a listed
# known issue: it runs and reports, but does not fail the target.
TOP_LIST  ?= dv/top/tests.txt
TOP_TESTS := $(shell awk '!/^\#/ && NF {print $$1}' $(TOP_LIST) 2>/dev/null)

$(BUILD)/top/sim: $(RTL) $(wildcard dv/top/*.sv dv/top/*.svh)
	@mkdir -p $(BUILD)/top
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/top -o sim --top-module tb_top -Idv/top \
	  $(RTL) $(wildcard dv/top/*_pkg.sv) $(filter-out %_pkg.sv,$(wildcard dv/top/*.sv))

top: $(addprefix top-,$(TOP_TESTS))

$(addprefix top-,$(TOP_TESTS)): top-%: $(BUILD)/top/sim $(PYTHON)
	@args=$$(awk -v name=$* '$$1 == name {sub(/#.*/, ""); $$1 = ""; print}' $(TOP_LIST)); \
	known=$$(awk -v name=$* '$$1 == name && /# known:/' $(TOP_LIST)); \
	cd $(BUILD)/top; \
	if ./sim $(SIMFLAGS) +test=$* $$args > $*.log 2>&1 \
	   && $(PYTHON) $(CURDIR)/dv/top/check_link.py $*.link >> $*.log 2>&1; then \
	  echo "PASS $*"; \
	elif [ -n "$$known" ]; then \
	  echo "KNOWN FAIL $* (a listed known issue, see README)"; \
	else \
	  echo "FAIL $* (see $(BUILD)/top/$*.log)"; tail -5 $*.log; exit 1; \
	fi

test: unit top

# TARGET 3 OVER THE WHOLE MATRIX
# The census test of the mask unit with every column visited. It simulates for about four minutes,
# so it runs outside CI, and make unit-mask keeps the 64-column run.
.PHONY: target3-full

target3-full:
	@mkdir -p $(BUILD)/target3-full
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/target3-full -o sim --top-module tb_mask \
	  -GCensusSweepColumns=256 -f dv/unit/mask/files.f dv/unit/mask/tb_mask.sv
	cd $(BUILD)/target3-full && ./sim $(SIMFLAGS) +src=$(CURDIR)/dv/unit/mask +target3_only

# COVERAGE
# Every unit and top-level test is rebuilt with line and cover-property coverage and run with the
# plusargs of make test. A failed run leaves a marker instead of stopping make, and dv/coverage.py
# prints the report and then fails unless tests.txt lists the test as known. A simulation that
# ends in $fatal writes no coverage file, so a failed run adds no data.
COV_DIR    := $(BUILD)/coverage
COV_DATA   := $(abspath $(COV_DIR))/data
COV_VFLAGS := $(VFLAGS) --coverage-line --coverage-user
COV_RUNS   := $(addprefix top_,$(TOP_TESTS)) $(addprefix unit_,$(UNITS))

.PHONY: coverage $(addprefix coverage-,$(COV_RUNS))

coverage: $(addprefix coverage-,$(COV_RUNS))
	python3 dv/coverage.py --data $(COV_DATA) --waivers dv/coverage_waivers.txt \
	  --output $(COV_DIR) --goal 90 $(COV_RUNS)

$(COV_DIR)/unit/%/sim: $(RTL) $(wildcard rtl/*.svh dv/unit/*/*.sv dv/unit/*/files.f)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_VFLAGS) --Mdir $(@D) -o sim --top-module tb_$* \
	  -f dv/unit/$*/files.f $(wildcard dv/unit/$*/*.sv) > $(@D)/build.log 2>&1 \
	  || { tail -20 $(@D)/build.log; exit 1; }

$(COV_DIR)/top/sim: $(RTL) $(wildcard rtl/*.svh dv/top/*.sv dv/top/*.svh)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_VFLAGS) --Mdir $(@D) -o sim --top-module tb_top -Idv/top \
	  $(RTL) $(wildcard dv/top/*_pkg.sv) $(filter-out %_pkg.sv,$(wildcard dv/top/*.sv)) \
	  > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }

$(addprefix coverage-unit_,$(UNITS)): coverage-unit_%: $(COV_DIR)/unit/%/sim $(PYTHON)
	@mkdir -p $(COV_DATA)
	@rm -f $(COV_DATA)/unit_$*.*
	@cd $(COV_DIR)/unit/$*; \
	if PATH=$(VENV)/bin:$$PATH ./sim $(SIMFLAGS) +src=$(CURDIR)/dv/unit/$* \
	     +verilator+coverage+file+$(COV_DATA)/unit_$*.dat > sim.log 2>&1; then \
	  echo "PASS unit $*"; \
	else \
	  echo "FAIL unit $* (see $(COV_DIR)/unit/$*/sim.log)"; tail -5 sim.log; \
	  rm -f $(COV_DATA)/unit_$*.dat; touch $(COV_DATA)/unit_$*.failed; \
	fi

$(addprefix coverage-top_,$(TOP_TESTS)): coverage-top_%: $(COV_DIR)/top/sim $(PYTHON)
	@mkdir -p $(COV_DATA)
	@rm -f $(COV_DATA)/top_$*.*
	@args=$$(awk -v name=$* '$$1 == name {sub(/#.*/, ""); $$1 = ""; print}' $(TOP_LIST)); \
	known=$$(awk -v name=$* '$$1 == name && /# known:/' $(TOP_LIST)); \
	cd $(COV_DIR)/top; \
	if ./sim $(SIMFLAGS) +test=$* $$args +verilator+coverage+file+$(COV_DATA)/top_$*.dat \
	     > $*.log 2>&1 \
	   && $(PYTHON) $(CURDIR)/dv/top/check_link.py $*.link >> $*.log 2>&1; then \
	  echo "PASS top $*"; \
	elif [ -n "$$known" ]; then \
	  echo "KNOWN FAIL top $* (a listed known issue, no coverage data)"; \
	  rm -f $(COV_DATA)/top_$*.dat; touch $(COV_DATA)/top_$*.known; \
	else \
	  echo "FAIL top $* (see $(COV_DIR)/top/$*.log)"; tail -5 $*.log; \
	  rm -f $(COV_DATA)/top_$*.dat; touch $(COV_DATA)/top_$*.failed; \
	fi

# FORMAL
# formal/buf: exclusive list ownership of the hit buffer at 16 entries and 8 bins, with 2 hold
# entries, a hold time-out of 3 bins and the walker cut free apart from releasing outside tick and
# sync cycles. Bounded at 6 cycles from reset, about 30 s with bitwuzla. Its cover task shows that
# the bound reaches a move to hold, a full hold table, a time-out in the tick of a move and the
# release of a held list, but not an empty free list. formal/match: frame order of the trigger
# queue at 4 entries and 2 skip records, bounded at 24 cycles from reset, about 13 minutes. Each
# proof has its own folder in formal/, and each task its own in $(BUILD)/formal. sby exits
# nonzero on a failed, undecided or timed-out proof or an unreached cover, so any of them fails
# the target.
FORMAL_PROOFS := buf match

.PHONY: $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(BUILD)/formal
	cd formal/$* && tasks=$$(sby --dumptasks $*.sby) && \
	if [ -z "$$tasks" ]; then \
	  sby -f -d $(abspath $(BUILD))/formal/$* $*.sby; \
	else \
	  for task in $$tasks; do sby -f -d $(abspath $(BUILD))/formal/$*_$$task $*.sby $$task || exit 1; done; \
	fi

# MUTANTS
mutants: $(PYTHON)
	mutants/run.sh

# SYNTHESIS AND LAYOUT
# The OpenROAD flow from $(FLOW_HOME) works in $(SYN_DIR). make pnr lays out one unit
# (PNR_UNIT), because the whole block is past 40,000 cells.
SYN_DIR   := $(abspath $(BUILD))/synth
PNR_UNIT  ?= plt_frame
NUM_CORES ?= 4
ORFS       = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk PLT_ROOT=$(CURDIR) NUM_CORES=$(NUM_CORES)

synth:
	@test -d "$(FLOW_HOME)" || { echo "FLOW_HOME does not point to the OpenROAD flow"; exit 1; }
	$(ORFS) PLT_TOP=plt_top WORK_HOME=$(SYN_DIR)/plt_top synth
	$(ORFS) PLT_TOP=plt_top WORK_HOME=$(SYN_DIR)/plt_top PLT_STAGE=synth PLT_REPORT_DIR=$(SYN_DIR) \
	  run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=sta

pnr:
	@test -d "$(FLOW_HOME)" || { echo "FLOW_HOME does not point to the OpenROAD flow"; exit 1; }
	$(ORFS) PLT_TOP=$(PNR_UNIT) WORK_HOME=$(SYN_DIR)/pnr/$(PNR_UNIT) finish
	$(ORFS) PLT_TOP=$(PNR_UNIT) WORK_HOME=$(SYN_DIR)/pnr/$(PNR_UNIT) PLT_STAGE=route \
	  PLT_REPORT_DIR=$(SYN_DIR)/pnr/$(PNR_UNIT) run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=sta

clean:
	rm -rf $(BUILD)
