# Pallet-ROC build and test entry points.

SHELL      := /bin/bash
BUILD      ?= build
RTL_F      := rtl/plt.f
RTL        := $(shell cat $(RTL_F))
VERILATOR  ?= verilator
VFLAGS     := --binary -j 0 --assert --timing -Wno-fatal --x-assign unique --x-initial unique \
              -Irtl -Idv -O2 --error-limit 20
SIMFLAGS   := +verilator+rand+reset+2 +verilator+seed+7
UNITS      := $(notdir $(wildcard dv/unit/*))
VENV       := $(BUILD)/venv
PYTHON     := $(VENV)/bin/python

.PHONY: all lint test elab unit top clean $(addprefix unit-,$(UNITS))

all: lint elab test

# PYTHON CHECKERS
$(PYTHON):
	python3 -m venv $(VENV)
	$(VENV)/bin/pip install -q reedsolo galois

# LINT
lint:
	$(VERILATOR) --lint-only -Wall -Irtl rtl/lint.vlt $(RTL) --top-module plt_top
	slang --top plt_top -Weverything -Wno-unused-but-set-variable $(RTL)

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
	cd $(BUILD)/unit/$* && PATH=$(CURDIR)/$(VENV)/bin:$$PATH ./sim $(SIMFLAGS) +src=$(CURDIR)/dv/unit/$*

# TOP-LEVEL TESTS
TOP_TESTS := $(shell sed -e 's/\#.*//' -e '/^ *$$/d' dv/top/tests.txt 2>/dev/null | awk '{print $$1}')

$(BUILD)/top/sim: $(RTL) $(wildcard dv/top/*.sv dv/top/*.svh)
	@mkdir -p $(BUILD)/top
	$(VERILATOR) $(VFLAGS) --Mdir $(BUILD)/top -o sim --top-module tb_top -Idv/top \
	  $(RTL) $(wildcard dv/top/*_pkg.sv) $(filter-out %_pkg.sv,$(wildcard dv/top/*.sv))

top: $(BUILD)/top/sim $(PYTHON)
	@set -e; cd $(BUILD)/top; fail=0; \
	while read -r name args; do \
	  case "$$name" in ''|\#*) continue;; esac; \
	  if ./sim $(SIMFLAGS) +test=$$name $$args > $$name.log 2>&1 \
	     && $(CURDIR)/$(PYTHON) $(CURDIR)/dv/top/check_link.py $$name.link >> $$name.log 2>&1; then \
	    echo "PASS $$name"; \
	  else \
	    echo "FAIL $$name (see $(BUILD)/top/$$name.log)"; tail -5 $$name.log; fail=1; \
	  fi; \
	done < $(CURDIR)/dv/top/tests.txt; exit $$fail

test: unit top

clean:
	rm -rf $(BUILD)
