# Pallet-ROC build and test entry points.

SHELL      := /bin/bash
BUILD      ?= build
RTL_F      := rtl/plt.f
RTL        := $(shell cat $(RTL_F))
VERILATOR  ?= verilator
VJOBS      ?= 0
# Verilator reports a failed static assertion as a USERFATAL warning, which -Wno-fatal would let
# pass, so it is made an error.
VFLAGS     := --binary -j $(VJOBS) --assert --timing -Wno-fatal -Werror-USERFATAL --x-assign unique \
              --x-initial unique -Irtl -Idv -O2 --error-limit 20
SIMFLAGS   := +verilator+rand+reset+2 +verilator+seed+7
UNITS      := $(notdir $(wildcard dv/unit/*))
VENV       := $(abspath $(BUILD))/venv
PYTHON     := $(VENV)/bin/python

.PHONY: all lint test elab unit top clean synth pnr mutants formal $(addprefix unit-,$(UNITS))

all: lint elab test

# COMPILER CACHE
# The unit and top-level sims compile through ccache where it is installed, with the cache in the
# build folder, so that a mutant build compiles only the files that its changed line reaches.
# Output groups are off, because their number follows -j and would give the same model other
# files, and so other cache entries, at another VJOBS. COPT sets the optimisation of the model's
# C++, Verilator's own -Os when empty.
COMPILER_CACHE ?= $(abspath $(BUILD))/ccache
COPT           ?=
CCACHE         := $(shell command -v ccache)
VBUILD          = $(if $(CCACHE),OBJCACHE=ccache CCACHE_DIR=$(COMPILER_CACHE)) \
                  $(VERILATOR) $(VFLAGS) --output-groups 0 \
                  $(if $(COPT),-MAKEFLAGS "OPT_FAST=$(COPT) OPT_GLOBAL=$(COPT)")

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

UNIT_SIMS := $(addprefix $(BUILD)/unit/,$(addsuffix /sim,$(UNITS)))

$(UNIT_SIMS): $(BUILD)/unit/%/sim: $(RTL) $(wildcard rtl/*.svh dv/unit/*/*.sv dv/unit/*/*.vlt dv/unit/*/files.f)
	@mkdir -p $(@D)
	$(VBUILD) --Mdir $(@D) -o sim --top-module tb_$* \
	  $(wildcard dv/unit/$*/*.vlt) -f dv/unit/$*/files.f $(wildcard dv/unit/$*/*.sv)

$(addprefix unit-,$(UNITS)): unit-%: $(BUILD)/unit/%/sim $(PYTHON)
	cd $(BUILD)/unit/$* && PATH=$(VENV)/bin:$$PATH ./sim $(SIMFLAGS) +src=$(CURDIR)/dv/unit/$*

# TOP-LEVEL TESTS
# A line of dv/top/tests.txt is "name plusargs". A line that also carries "# known:" is a listed
# known issue: it runs and reports, but does not fail the target.
TOP_LIST  ?= dv/top/tests.txt
TOP_TESTS := $(shell awk '!/^\#/ && NF {print $$1}' $(TOP_LIST) 2>/dev/null)
test_args  = awk -v name=$(1) '$$1 == name {sub(/\#.*/, ""); $$1 = ""; print}' $(2)

.PHONY: $(addprefix top-,$(TOP_TESTS))

$(BUILD)/top/sim: $(RTL) $(wildcard rtl/*.svh dv/top/*.sv dv/top/*.svh dv/top/*.vlt)
	@mkdir -p $(BUILD)/top
	$(VBUILD) --Mdir $(BUILD)/top -o sim --top-module tb_top -Idv/top \
	  $(wildcard dv/top/*.vlt) $(RTL) $(wildcard dv/top/*_pkg.sv) \
	  $(filter-out %_pkg.sv,$(wildcard dv/top/*.sv))

top: $(addprefix top-,$(TOP_TESTS))

$(addprefix top-,$(TOP_TESTS)): top-%: $(BUILD)/top/sim $(PYTHON)
	@args=$$($(call test_args,$*,$(TOP_LIST))); \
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

$(COV_DIR)/unit/%/sim: $(RTL) $(wildcard rtl/*.svh dv/unit/*/*.sv dv/unit/*/*.vlt dv/unit/*/files.f)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_VFLAGS) --Mdir $(@D) -o sim --top-module tb_$* \
	  $(wildcard dv/unit/$*/*.vlt) -f dv/unit/$*/files.f $(wildcard dv/unit/$*/*.sv) \
	  > $(@D)/build.log 2>&1 || { tail -20 $(@D)/build.log; exit 1; }

$(COV_DIR)/top/sim: $(RTL) $(wildcard rtl/*.svh dv/top/*.sv dv/top/*.svh dv/top/*.vlt)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_VFLAGS) --Mdir $(@D) -o sim --top-module tb_top -Idv/top \
	  $(wildcard dv/top/*.vlt) $(RTL) $(wildcard dv/top/*_pkg.sv) \
	  $(filter-out %_pkg.sv,$(wildcard dv/top/*.sv)) \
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
	@args=$$($(call test_args,$*,$(TOP_LIST))); \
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
# sync cycles. The harness keeps an owner and a rank for every entry and checks them against the
# heads, tails, counts and next pointers. Bounded at 8 cycles from reset, about 2 minutes with
# bitwuzla, because k-induction and abc pdr on the same checks stay undecided. The buffer loads its
# time base a cycle ahead, so the first cycle after reset has no tick or sync. Its cover task shows
# that the bound reaches a full hold table, a time-out in the tick of a move and the release of a
# held list, but not an empty free list. formal/match: frame order of the trigger queue at 4
# entries and 2 skip records, with syncs and vetoed accept edges, bounded at 24 cycles from reset,
# about 7 minutes. Its cover task reaches a finished item, a skipped item, a freed entry, an item
# with repeats, a sync with events queued, a vetoed edge and finished items of accepts after each.
# make formal-long runs the frame order proof at 26 cycles, the first bound that reaches a frame
# after a vetoed edge, outside CI, in about 21 minutes. Each proof has its own folder in formal/,
# and each task its own in $(BUILD)/formal. make formal runs the default tasks of each sby file.
# sby exits nonzero on a failed, undecided or timed-out proof or an unreached cover, so any of
# them fails the target.
FORMAL_PROOFS := buf match

.PHONY: formal-long $(addprefix formal-,$(FORMAL_PROOFS))

formal: $(addprefix formal-,$(FORMAL_PROOFS))

formal-long:
	@mkdir -p $(BUILD)/formal
	cd formal/match && sby -f -d $(abspath $(BUILD))/formal/match_long match.sby long

$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(BUILD)/formal
	cd formal/$* && tasks=$$(sby --dumpdefaults $*.sby) && \
	if [ -z "$$tasks" ]; then \
	  sby -f -d $(abspath $(BUILD))/formal/$* $*.sby; \
	else \
	  for task in $$tasks; do sby -f -d $(abspath $(BUILD))/formal/$*_$$task $*.sby $$task || exit 1; done; \
	fi

# MUTANTS
# make mutants runs every row of mutants/table.csv against its unit test, and make mutants-top against
# its top-level test, each row in its own copy of the tree. The unchanged unit sims are built first
# and fill the compiler cache, so a unit row compiles only the C++ files that its changed line
# reaches, about 15 s of CPU time per row with its test against 60 s for a unit build without the
# cache. A top-level row compiles at -O0, about 2 minutes of CPU time against 12 at -Os, and most of
# its C++ files still come from the cache, so a row with its test takes under a minute to about four.
# Its test runs about six times slower than at -Os. Every build runs one job, one row per core,
# because a build from the cache has little to share out. mutants-top builds the whole testbench for
# every row and runs outside CI.
# MUTANT_IDS names the rows to run, every row when empty.
MUTANT_BUILD ?= $(abspath $(BUILD))/mutants
MUTANT_JOBS  ?= $(shell nproc)
MUTANT_VJOBS ?= 1
MUTANT_IDS   ?=
MUTANT_ENV    = MUTANT_BUILD=$(MUTANT_BUILD) MUTANT_JOBS=$(MUTANT_JOBS) VJOBS=$(MUTANT_VJOBS) VENV=$(VENV) \
                COMPILER_CACHE=$(COMPILER_CACHE)

.PHONY: mutants-top mutants-equiv

mutants: $(PYTHON) $(UNIT_SIMS)
	$(MUTANT_ENV) mutants/run.sh $(MUTANT_IDS)

mutants-top: $(PYTHON)
	$(MUTANT_ENV) mutants/run.sh --top $(MUTANT_IDS)

# The equivalence proofs of the waived rows, one harness per row in formal/mutants, a few minutes in
# all. They run outside CI.
mutants-equiv:
	MUTANT_BUILD=$(MUTANT_BUILD) mutants/equiv.sh

# SYNTHESIS AND LAYOUT
# The OpenROAD flow from $(FLOW_HOME) works in $(SYN_DIR), outside the sources. The whole block is
# past 40,000 cells, so make pnr lays out its units one after another, each from the same config
# and SDC. PNR_UNIT=<unit> on the command line picks one of them; it is not read from the
# environment, so a plain make pnr always lays out every unit.
SYN_DIR   := $(abspath $(BUILD))/synth
PNR_UNITS := plt_timebase plt_cap plt_buf plt_trig plt_match plt_frame plt_mask plt_ctl
PNR_UNIT  := all
NUM_CORES ?= 4
ORFS       = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
             DESIGN_CONFIG=$(CURDIR)/syn/config.mk PLT_ROOT=$(CURDIR) NUM_CORES=$(NUM_CORES)
RESULTS    = run RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=results

# The flow reruns a stage when the RTL or the SDC changes, but not when one of these does, so make
# synth and make pnr remove a flow folder with a result older than one of them and start it again.
LAYOUT_INPUTS := syn/config.mk syn/cts.tcl syn/hierarchy.tcl $(RTL_F)
define restart_stale
for input in $(LAYOUT_INPUTS); do \
  if [ -n "$$(find $(1)/results -type f ! -newer $$input -print -quit 2>/dev/null)" ]; then \
    echo "$(2): $$input changed after the run, which is started again"; rm -rf $(1); \
  fi; \
done
endef

.PHONY: flow-home gate-x gate-cells gate-test

flow-home:
	@test -f "$(FLOW_HOME)/Makefile" \
	  || { echo "FLOW_HOME does not point to the OpenROAD flow"; exit 1; }

synth: flow-home
	@$(call restart_stale,$(SYN_DIR)/plt_top,plt_top)
	$(ORFS) PLT_TOP=plt_top WORK_HOME=$(SYN_DIR)/plt_top synth
	$(ORFS) PLT_TOP=plt_top WORK_HOME=$(SYN_DIR)/plt_top PLT_STAGE=synth $(RESULTS)

# A unit whose flow stops gets a line that says so instead of a row, and the target fails after
# the other units have run.
pnr: flow-home
	@status=0; rows=$(SYN_DIR)/pnr/rows.txt; mkdir -p $(SYN_DIR)/pnr; : > $$rows; \
	for unit in $(if $(filter all,$(PNR_UNIT)),$(PNR_UNITS),$(PNR_UNIT)); do \
	  log=$(SYN_DIR)/pnr/$$unit.results.log; rm -f $$log; \
	  $(call restart_stale,$(SYN_DIR)/pnr/$$unit,$$unit); \
	  $(ORFS) PLT_TOP=$$unit WORK_HOME=$(SYN_DIR)/pnr/$$unit finish \
	    && $(ORFS) PLT_TOP=$$unit WORK_HOME=$(SYN_DIR)/pnr/$$unit PLT_STAGE=route $(RESULTS) \
	         > $$log 2>&1 || status=1; \
	  if grep -q '^ROW ' $$log 2>/dev/null; then \
	    grep -h '^ROW ' $$log | cut -c5- >> $$rows; \
	  else \
	    echo "$$unit: the flow stopped before the results" >> $$rows; status=1; \
	  fi; \
	  grep -h '^FAIL ' $$log 2>/dev/null >> $$rows || true; \
	done; \
	grep -h '^HEAD ' $(SYN_DIR)/pnr/*.results.log 2>/dev/null | head -1 | cut -c6-; cat $$rows; \
	exit $$status

# NETLIST TESTS
# The netlist of make synth runs with our own models of the RAM macros. gate-x starts it from
# unknown state in Icarus on the stock ASAP7 cell models. gate-test runs the smoke test under tb_top
# and random_traffic under tb_top in Verilator, and smoke again with an upset in one copy of a
# configuration bit. That run must end with exactly one error, the TMR correction that the counter
# check does not expect.
GATE_DIR     := $(abspath $(BUILD))/gate
GATE_NETLIST ?= $(SYN_DIR)/plt_top/results/asap7/plt_top/base/1_2_yosys.v
GATE_UPSET   ?= 1000
GATE_TESTS   ?= smoke random_traffic
CELL_DIR      = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS   = $(wildcard $(CELL_DIR)/*RVT*.v) $(CELL_DIR)/empty.v
CELL_LIBS     = $(foreach family,AO INVBUF OA SEQ SIMPLE,\
                  $(wildcard $(FLOW_HOME)/platforms/asap7/lib/NLDM/asap7sc7p5t_$(family)_RVT_TT_nldm_*.lib*))

$(GATE_NETLIST):
	@echo "no synthesized netlist at $(GATE_NETLIST), run make synth first"; exit 1

gate-x: flow-home $(GATE_NETLIST)
	@mkdir -p $(GATE_DIR)
	iverilog -g2012 -o $(GATE_DIR)/gate_x.vvp -s tb_gate_x dv/gate/tb_gate_x.sv \
	  dv/gate/tb_ram_macros.v $(GATE_NETLIST) $(CELL_MODELS) > $(GATE_DIR)/gate_x_build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(GATE_DIR)/gate_x_build.log | tail -20; exit 1; }
	@cd $(GATE_DIR); vvp -n gate_x.vvp > gate_x.log 2>&1; status=$$?; cat gate_x.log; \
	[ $$status -eq 0 ] && grep -q '^PASS gate_x' gate_x.log

# Verilator does not get through the stock cell models of the whole netlist, so it reads models
# that yosys writes from the Liberty files, and gate-cells compares those with the stock models.
$(GATE_DIR)/cells.v: $(CELL_LIBS) | flow-home
	@mkdir -p $(GATE_DIR)
	yosys -q -p "read_liberty -ignore_miss_func $(CELL_LIBS); write_verilog -noattr $@"

gate-cells: flow-home $(GATE_DIR)/cells.v $(GATE_NETLIST)
	python3 dv/gate/check_cells.py $(GATE_NETLIST) $(GATE_DIR)/cells.v $(GATE_DIR)/cells_tb.v \
	  $(GATE_DIR)/cells_lib.v
	iverilog -g2012 -o $(GATE_DIR)/cells.vvp -s tb_gate_cells $(GATE_DIR)/cells_tb.v \
	  $(GATE_DIR)/cells_lib.v $(CELL_MODELS) > $(GATE_DIR)/cells_build.log 2>&1 \
	  || { grep -v 'sorry: ifnone' $(GATE_DIR)/cells_build.log | tail -20; exit 1; }
	@vvp -n $(GATE_DIR)/cells.vvp > $(GATE_DIR)/cells.log 2>&1; status=$$?; cat $(GATE_DIR)/cells.log; \
	[ $$status -eq 0 ] && grep -q '^PASS gate cells' $(GATE_DIR)/cells.log

# The generated code of the netlist is compiled without optimization, because at -Os the compiler
# takes hours on one region's buffer alone. The eight plt_buf are built once, as a library that the
# rest of the netlist links, and the compiler runs after Verilator has exited, because the whole
# netlist in one run needs over 9 GB even as a hierarchical build. find_copies.py looks up the copy
# flops by module, since the netlist keeps the voters and the region units as instances.
GATE_OPT := -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0" --timescale-override 1ps/1ps

$(GATE_DIR)/sim: $(GATE_NETLIST) $(GATE_DIR)/cells.v $(wildcard dv/top/*.sv dv/top/*.svh) \
                 dv/gate/find_copies.py dv/gate/tb_gate_upset.sv dv/gate/tb_ram_macros.v \
                 rtl/plt_pkg.sv rtl/plt_reg_pkg.sv
	@mkdir -p $(GATE_DIR)/buf
	python3 dv/gate/find_copies.py $(GATE_NETLIST) $(GATE_DIR)/gate_copies.svh
	awk '/^module plt_buf\(/, /^endmodule/' $(GATE_NETLIST) > $(GATE_DIR)/buf/netlist.v
	awk '/^module plt_buf\(/, /^endmodule/ {next} 1' $(GATE_NETLIST) > $(GATE_DIR)/netlist.v
	$(VERILATOR) --cc --build -j $(VJOBS) -O2 -Wno-fatal --x-assign unique --x-initial unique \
	  $(GATE_OPT) --lib-create plt_buf --top-module plt_buf --Mdir $(GATE_DIR)/buf \
	  $(GATE_DIR)/buf/netlist.v $(GATE_DIR)/cells.v dv/gate/tb_ram_macros.v \
	  > $(GATE_DIR)/build.log 2>&1 || { tail -20 $(GATE_DIR)/build.log; exit 1; }
	$(VERILATOR) $(filter-out --binary,$(VFLAGS)) --cc --exe --main $(GATE_OPT) -DPLT_GATE \
	  --Mdir $(GATE_DIR) -o sim --top-module tb_top -Idv/top -I$(GATE_DIR) rtl/plt_pkg.sv \
	  rtl/plt_reg_pkg.sv $(wildcard dv/top/*_pkg.sv) $(filter-out %_pkg.sv,$(wildcard dv/top/*.sv)) \
	  dv/gate/tb_gate_upset.sv dv/gate/tb_ram_macros.v $(GATE_DIR)/netlist.v $(GATE_DIR)/cells.v \
	  $(GATE_DIR)/buf/plt_buf.sv $(GATE_DIR)/buf/libplt_buf.a \
	  >> $(GATE_DIR)/build.log 2>&1 || { tail -20 $(GATE_DIR)/build.log; exit 1; }
	$(MAKE) -C $(GATE_DIR) -f Vtb_top.mk -j $(if $(filter 0,$(VJOBS)),$(shell nproc),$(VJOBS)) \
	  OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0 >> $(GATE_DIR)/build.log 2>&1 \
	  || { tail -20 $(GATE_DIR)/build.log; exit 1; }

gate-test: flow-home gate-cells $(GATE_DIR)/sim $(PYTHON)
	@cd $(GATE_DIR); \
	for test in $(GATE_TESTS); do \
	  args=$$($(call test_args,$$test,$(CURDIR)/dv/top/tests.txt)); \
	  if ./sim $(SIMFLAGS) +test=$$test $$args > $$test.log 2>&1 \
	     && $(PYTHON) $(CURDIR)/dv/top/check_link.py $$test.link >> $$test.log 2>&1; then \
	    echo "PASS gate $$test"; \
	  else \
	    echo "FAIL gate $$test (see $(GATE_DIR)/$$test.log)"; tail -5 $$test.log; exit 1; \
	  fi; \
	done; \
	args=$$($(call test_args,smoke,$(CURDIR)/dv/top/tests.txt)); \
	./sim $(SIMFLAGS) +test=smoke $$args +gate_upset=$(GATE_UPSET) > smoke_upset.log 2>&1; \
	if grep -q '^  gate upset: copy 1' smoke_upset.log \
	   && [ "$$(grep -c '^ERROR' smoke_upset.log)" -eq 1 ] \
	   && grep -q '^ERROR counters.* 0 uncorrectable ECC errors and 1 TMR corrections' \
	        smoke_upset.log \
	   && $(PYTHON) $(CURDIR)/dv/top/check_link.py smoke.link >> smoke_upset.log 2>&1; then \
	  echo "PASS gate smoke with an upset in one configuration copy"; \
	else \
	  echo "FAIL gate smoke with an upset (see $(GATE_DIR)/smoke_upset.log)"; \
	  tail -5 smoke_upset.log; exit 1; \
	fi

clean:
	rm -rf $(BUILD)
