# Panaro-INA build and regression targets.

BUILD     ?= build
JOBS      ?= 2
VERILATOR ?= verilator
SLANG     ?= slang
YOSYS     ?= yosys

RTL_FLIST := rtl/pna.f
VLT       := rtl/verilator.vlt
UNITS     := $(patsubst dv/unit/%/tb.f,%,$(wildcard dv/unit/*/tb.f))

# Regression builds: NumQueues PoolLines MaxFanin
CFG_small  := 16 256 2
CFG_medium := 64 1024 16
CFG_full   := 256 4096 64
CONFIGS    := small medium full

params = -GNumQueues=$(word 1,$(CFG_$(1))) -GPoolLines=$(word 2,$(CFG_$(1))) -GMaxFanin=$(word 3,$(CFG_$(1)))

# Unit testbenches build without C++ optimization: their runs are short and some testbench classes
# expand into very large C++ files that take many minutes to optimize.
VFLAGS_SIM := --binary --timing --assert -j $(JOBS) --x-assign unique --x-initial unique \
              -Wno-fatal -Wno-lint -Wno-style $(VLT) \
              -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
VFLAGS_EXTRA ?=

.PHONY: all ci lint lint-one elab test test-units test-top unit mutants model synth gls formal coverage clean

all: lint elab test

PAR ?= $(shell n=$$(nproc 2>/dev/null || echo 2); echo $$(( n > 2 ? n / 2 : 1 )))

# The command CI runs
ci: lint elab
	@$(MAKE) --no-print-directory -j $(PAR) test-units
	@$(MAKE) --no-print-directory test-top
	@$(MAKE) --no-print-directory mutants
	@$(MAKE) --no-print-directory formal

# ---------------------------------------------------------------------------
# LINT
# ---------------------------------------------------------------------------
lint:
	@set -e; for c in $(CONFIGS); do $(MAKE) --no-print-directory lint-one CFG=$$c; done

lint-one:
	@echo "lint $(CFG): verilator -Wall"
	@$(VERILATOR) --lint-only -Wall $(VLT) -f $(RTL_FLIST) --top-module pna_top $(call params,$(CFG))
	@echo "lint $(CFG): slang"
	@$(SLANG) -q -f $(RTL_FLIST) --top pna_top $(subst -G,-G ,$(call params,$(CFG)))

# ---------------------------------------------------------------------------
# ELABORATION
# ---------------------------------------------------------------------------
elab:
	@mkdir -p $(BUILD)/elab
	BUILD=$(BUILD) $(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# ---------------------------------------------------------------------------
# SIMULATION
# ---------------------------------------------------------------------------
# One unit testbench: the unit's own file list, dv/unit/<unit>/tb.f, top tb_<unit>, tests in dv/unit/<unit>/tests.txt.
# Tests listed in dv/unit/known_failures.txt (unit test reason) are reported without failing the run.
unit:
	@test -n "$(UNIT)" || (echo "UNIT is not set"; exit 1)
	@mkdir -p $(BUILD)/unit/$(UNIT)
	$(VERILATOR) $(VFLAGS_SIM) $(VFLAGS_EXTRA) -f rtl/common.f -f rtl/pna_$(UNIT).f -f dv/unit/$(UNIT)/tb.f --top-module tb_$(UNIT) \
	  -Mdir $(BUILD)/unit/$(UNIT)/obj -o ../sim >$(BUILD)/unit/$(UNIT)/build.log 2>&1 \
	  || (tail -40 $(BUILD)/unit/$(UNIT)/build.log; exit 1)
	@known=dv/unit/known_failures.txt; while read -r name args; do \
	  case "$$name" in ''|'#'*) continue;; esac; \
	  log=$(BUILD)/unit/$(UNIT)/$$name.log; \
	  listed=0; grep -q -E "^$(UNIT) $$name( |$$)" $$known && listed=1; \
	  if $(BUILD)/unit/$(UNIT)/sim +verilator+rand+reset+2 +verilator+coverage+file+$(BUILD)/unit/$(UNIT)/$$name.dat \
	      $$args >$$log 2>&1 && grep -q "^PASS" $$log; then \
	    if [ $$listed = 1 ]; then echo "NOTE unit $(UNIT) $$name passes but is listed in $$known"; \
	    else echo "PASS unit $(UNIT) $$name"; fi; \
	  elif [ $$listed = 1 ]; then echo "KNOWN-FAIL unit $(UNIT) $$name"; \
	  else echo "FAIL unit $(UNIT) $$name"; tail -30 $$log; exit 1; fi; \
	done < dv/unit/$(UNIT)/tests.txt

test: test-units test-top

test-units: $(addprefix unit-,$(UNITS))

unit-%:
	@$(MAKE) --no-print-directory unit UNIT=$*

# Top-level suite in the three builds; tests in dv/top/known_failures.txt are reported without failing
test-top:
	BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/run_top.sh

# ---------------------------------------------------------------------------
# PLANTED FAULTS
# ---------------------------------------------------------------------------
# Each row of dv/mutants/mutants.tsv is applied to a copy of the tree and run against its unit's tests.
mutants:
	python3 dv/mutants/mutants.py run --build $(BUILD) --jobs $(PAR)

# ---------------------------------------------------------------------------
# PROTOCOL MODELS (outside CI)
# ---------------------------------------------------------------------------
MODELS := credit_msg credit_pipe

model:
	@mkdir -p $(BUILD)/model
	@set -e; for m in $(MODELS); do \
	  echo "model $$m"; \
	  rumur --threads 1 --pack-state off model/$$m.m -o $(BUILD)/model/$$m.c; \
	  cc -O2 -mcx16 -o $(BUILD)/model/$$m $(BUILD)/model/$$m.c -lpthread; \
	  timeout 300 $(BUILD)/model/$$m; \
	done

# ---------------------------------------------------------------------------
# SYNTHESIS (outside CI)
# ---------------------------------------------------------------------------
# Full build in the OpenROAD flow at $$FLOW_HOME: every unit, then the whole engine, timed before placement
synth:
	syn/synth.sh $(BUILD)/synth

# Gate-level simulation of the small build: the whole engine synthesized flat in the same flow, one
# top-level test on the netlist in Verilator, and the reset from an unknown state in Icarus
gls:
	JOBS=$(JOBS) dv/gls/gls.sh $(BUILD)/gls

# ---------------------------------------------------------------------------
# FORMAL PROOFS
# ---------------------------------------------------------------------------
# SymbiYosys proofs at small sizes, one harness per folder in dv/formal; any result but PASS fails.
formal:
	BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/run_formal.sh

# ---------------------------------------------------------------------------
# COVERAGE (outside CI)
# ---------------------------------------------------------------------------
# Line and branch coverage of the RTL and the cover points of dv/coverage, over every unit test line and
# every top-level line, merged and checked against 90 % per unit and overall. The builds skip C++
# optimization, because the instrumented models take far longer to optimize than the tests take to run.
# The unit and top-level halves run side by side, because most of each is a single-threaded simulation.
COV_BUILD  := $(BUILD)/coverage
COV_VFLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt \
              -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0

coverage:
	@rm -rf $(COV_BUILD)
	@mkdir -p $(COV_BUILD)
	@status=0; \
	( failed=0; for u in $(UNITS); do \
	    $(MAKE) --no-print-directory unit UNIT=$$u BUILD=$(COV_BUILD) VFLAGS_EXTRA="$(COV_VFLAGS)" || failed=1; \
	  done; exit $$failed ) >$(COV_BUILD)/units.log 2>&1 & units=$$!; \
	BUILD=$(COV_BUILD) JOBS=$(JOBS) VFLAGS_EXTRA="$(COV_VFLAGS) dv/coverage/pna_cov_top.sv" \
	  dv/scripts/run_top.sh >$(COV_BUILD)/top.log 2>&1 || status=1; \
	wait $$units || status=1; \
	grep -v '^verilator\|^  ' $(COV_BUILD)/units.log; cat $(COV_BUILD)/top.log; \
	python3 dv/coverage/cov_report.py --build $(COV_BUILD) --check-inputs || status=1; \
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/unit/*/*.dat $(COV_BUILD)/top/*.dat || status=1; \
	verilator_coverage --annotate $(COV_BUILD)/annotated $(COV_BUILD)/merged.dat >/dev/null || status=1; \
	python3 dv/coverage/cov_report.py --build $(COV_BUILD) --merged $(COV_BUILD)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt || status=1; \
	if [ $$status -ne 0 ]; then echo "FAIL coverage"; fi; \
	exit $$status

clean:
	rm -rf $(BUILD)
