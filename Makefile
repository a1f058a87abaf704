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

# Unit testbenches build their C++ without optimization, because most of their runs are short and some
# testbench classes expand into large files that take minutes to optimize. The units whose tests run
# longest build the model files at -O1, which runs them about four times faster for some 20 s of build.
OPT_UNITS  := acl sid_lpm
unit_opt    = $(if $(filter $(1),$(OPT_UNITS)),-O1,-O0)
VFLAGS_SIM := --binary --timing --assert --x-assign unique --x-initial unique \
              -Wno-fatal -Wno-lint -Wno-style $(VLT) \
              -MAKEFLAGS OPT_SLOW=-O0 -MAKEFLAGS OPT_GLOBAL=-O0
VFLAGS_EXTRA ?=

.PHONY: all ci lint lint-one elab test test-units test-top unit mutants model synth pnr gls formal \
        coverage clean run-all run-builds run-lines FORCE

all: lint elab test

# Simulations run at once by test and coverage, and by CI on every core
PAR    ?= $(shell n=$$(nproc 2>/dev/null || echo 2); echo $$(( n > 2 ? n / 2 : 1 )))
CI_PAR ?= $(shell nproc 2>/dev/null || echo 2)

# The command CI runs: every stage runs, and each prints its result and time
ci:
	@mkdir -p $(BUILD); rm -f $(BUILD)/ci.log; status=0; \
	for stage in lint elab coverage mutants formal; do \
	  start=$$(date +%s); \
	  case $$stage in \
	    formal) args="JOBS=$(CI_PAR)";; \
	    *)      args="PAR=$(CI_PAR)";; \
	  esac; \
	  if $(MAKE) --no-print-directory $$stage $$args; then result=PASS; else result=FAIL; status=1; fi; \
	  echo "ci $$stage: $$result in $$(( $$(date +%s) - start )) s" >>$(BUILD)/ci.log; \
	  tail -n 1 $(BUILD)/ci.log; \
	done; \
	echo "ci summary:"; cat $(BUILD)/ci.log; \
	echo "ci: $$(grep -c ': PASS in' $(BUILD)/ci.log) passed, $$(grep -c ': FAIL in' $(BUILD)/ci.log) failed"; \
	exit $$status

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
# One unit testbench: the unit's own file list, dv/unit/<unit>/tb.f, top tb_<unit>, tests in
# dv/unit/<unit>/tests.txt. Tests listed in dv/unit/known_failures.txt (unit test reason) are reported
# without failing the run.
unit_vflags = $(VFLAGS_SIM) -MAKEFLAGS OPT_FAST=$(call unit_opt,$(1)) $(VFLAGS_EXTRA)

unit:
	@test -n "$(UNIT)" || (echo "UNIT is not set"; exit 1)
	@BUILD=$(BUILD) JOBS=$(JOBS) VFLAGS="$(call unit_vflags,$(UNIT))" dv/scripts/run_unit.sh $(UNIT)

# Every unit and top-level line on plain builds, PAR at a time
test:
	@$(MAKE) --no-print-directory run-all RUN_BUILD=$(BUILD) RUN_COV=0

test-units: $(addprefix unit-,$(UNITS))

unit-%:
	@$(MAKE) --no-print-directory unit UNIT=$*

# Top-level suite in the three builds; tests in dv/top/known_failures.txt are reported without failing
test-top:
	BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/run_top.sh

# ---------------------------------------------------------------------------
# TEST LINES
# ---------------------------------------------------------------------------
# Each line of a test list is a target of its own, unit/<unit>/<name> or top/<name>_<build>_s<seed>. All
# builds are made first, PAR at a time, and then the lines run PAR at a time with the longest first,
# because the run cannot end before they do. A make that waits for a line's build skips that line
# until its next pass over the list, which would start the longest lines last. Every line runs, and
# run-all counts the results.
RUN_BUILD ?= $(BUILD)
RUN_COV   ?= 0
COV_VFLAGS := --coverage-line --coverage-user dv/coverage/coverage.vlt

UNIT_LINES := $(foreach u,$(UNITS),$(addprefix unit/$(u)/,$(shell \
                awk '!/^[[:space:]]*(\#|$$)/ {print $$1}' dv/unit/$(u)/tests.txt)))
# top stem and build: name_build_sSEED:build
top_stems   = awk '!/^[[:space:]]*(\#|$$)/ {s = 1; for (i = 3; i <= NF; i++) if ($$i ~ /^\+seed=/) \
                s = substr($$i, 7); print $$1 "_" $$2 "_s" s ":" $$2 " " $$0}' dv/top/tests.txt
TOP_MAP    := $(shell $(top_stems) | cut -d ' ' -f 1)
TOP_LINES  := $(foreach m,$(TOP_MAP),top/$(firstword $(subst :, ,$(m))))
top_build   = $(word 2,$(subst :, ,$(filter $(1):%,$(TOP_MAP))))
TOP_BUILDS := $(sort $(foreach m,$(TOP_MAP),$(lastword $(subst :, ,$(m)))))

# Lines of ten seconds or more on an instrumented build, longest first
LONG_LINES := top/hitless_full_s23 top/table_full_small_s40 unit/sid_lpm/storage unit/sid_lpm/capacity_all64 \
              top/seq_wrap_small_s48 unit/sid_lpm/capacity_all40 top/acl_shapes_full_s70 unit/sid_lpm/random \
              top/intake_full_s22 unit/sid_lpm/exhaust top/rand_mix_full_s45 unit/sid_lpm/dense \
              top/rand_mix_full_s13 top/ops_all_full_s16 unit/sid_lpm/commit_mid top/chaos_small_s50
ALL_LINES  := $(TOP_LINES) $(UNIT_LINES)
RUN_LINES  := $(foreach l,$(LONG_LINES),$(filter $(l),$(ALL_LINES))) $(filter-out $(LONG_LINES),$(ALL_LINES))
RESULTS     = $(addprefix $(RUN_BUILD)/,$(addsuffix .result,$(RUN_LINES)))
SIMS        = $(foreach b,$(TOP_BUILDS),$(RUN_BUILD)/top/$(b)/sim) $(foreach u,$(UNITS),$(RUN_BUILD)/unit/$(u)/sim)

# Two lines with one name, build and seed would share their logs and data
DUP_LINES   = $(strip $(foreach l,$(sort $(ALL_LINES)),$(if $(word 2,$(filter $(l),$(ALL_LINES))),$(l))))

run-all:
	@if [ -n "$(DUP_LINES)" ]; then echo "FAIL test lists: more than one line named $(DUP_LINES)"; exit 1; fi
	@rm -f $(RESULTS)
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -k -j $(PAR) run-builds RUN_BUILD=$(RUN_BUILD) RUN_COV=$(RUN_COV) RUN_PHASE=build; \
	echo "builds: $$(( $$(date +%s) - start )) s"; \
	$(MAKE) --no-print-directory -k -j $(PAR) run-lines RUN_BUILD=$(RUN_BUILD) RUN_COV=$(RUN_COV); \
	passed=0; failed=0; known=0; \
	for line in $(RUN_LINES); do \
	  result=$(RUN_BUILD)/$$line.result; \
	  if [ ! -f $$result ]; then \
	    echo "NOT RUN $$line"; failed=$$((failed + 1)); \
	  elif ! grep -q '^exit 0$$' $$result || grep -q '^FAIL' $$result; then \
	    grep -v -e '^exit' -e '^top-level tests' $$result; failed=$$((failed + 1)); \
	  elif grep -q '^KNOWN-FAIL' $$result; then \
	    known=$$((known + 1)); \
	  else \
	    passed=$$((passed + 1)); \
	  fi; \
	done; \
	echo "test lines: $$known known failures, $$(( $$(date +%s) - start )) s on $(PAR) at a time"; \
	echo "tests: $$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

run-builds: $(SIMS)

run-lines: $(RESULTS)

.SECONDEXPANSION:

$(RUN_BUILD)/unit/%/sim: $(if $(RUN_PHASE),FORCE)
	@RUN_STEP=build BUILD=$(RUN_BUILD) JOBS=$(JOBS) \
	  VFLAGS="$(call unit_vflags,$*) $(if $(filter 1,$(RUN_COV)),$(COV_VFLAGS))" dv/scripts/run_unit.sh $*

$(RUN_BUILD)/top/%/sim: $(if $(RUN_PHASE),FORCE)
	@RUN_STEP=build BUILD=$(RUN_BUILD) JOBS=$(JOBS) \
	  VFLAGS_EXTRA="$(if $(filter 1,$(RUN_COV)),$(COV_VFLAGS) dv/coverage/pna_cov_top.sv)" \
	  dv/scripts/run_top.sh '[[:space:]]+$*[[:space:]]'

$(RUN_BUILD)/unit/%.result: $(RUN_BUILD)/unit/$$(dir $$*)sim
	@RUN_STEP=run BUILD=$(RUN_BUILD) dv/scripts/run_unit.sh $(patsubst %/,%,$(dir $*)) $(notdir $*) \
	  >$@.log 2>&1; echo "exit $$?" >>$@.log; \
	grep -E '^(PASS|FAIL|KNOWN-FAIL|NOTE)' $@.log; mv $@.log $@

# The line is found again by its stem and handed to run_top.sh as an exact pattern
$(RUN_BUILD)/top/%.result: $(RUN_BUILD)/top/$$(call top_build,$$*)/sim
	@line=$$($(top_stems) | awk -v key='$*:$(call top_build,$*)' '$$1 == key {sub(/^[^ ]* /, ""); print; exit}'); \
	pattern=$$(printf '%s' "$$line" | sed 's/[][\.*^$$+?(){}|]/\\&/g'); \
	RUN_STEP=run BUILD=$(RUN_BUILD) dv/scripts/run_top.sh "^$$pattern\$$" >$@.log 2>&1; echo "exit $$?" >>$@.log; \
	grep -E '^(PASS|FAIL|KNOWN-FAIL|NOTE)' $@.log; mv $@.log $@

FORCE:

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
# LAYOUT (outside CI)
# ---------------------------------------------------------------------------
# Each unit through detailed route at 600 MHz, at the size named after it (UNIT:SIZE[:BLOCK]). A unit
# past about 40,000 cells at the full size runs at the small build. pna_sid_lpm, which has no size
# parameter, runs block by block, each block with the sizes that the unit passes it (syn/config.mk).
# PNR_RUNS picks other runs.
PNA_SID_LPM_BLOCKS := search update root walk rebuild mknode release alloc
PNR_RUNS ?= tblmgr:full acl:full repl:full credit:small emit:small ctx:full csr:full accum:small \
            parse:full $(foreach block,$(PNA_SID_LPM_BLOCKS),sid_lpm:full:sid_lpm_$(block))

pnr:
	syn/pnr.sh $(BUILD)/pnr $(PNR_RUNS)

# ---------------------------------------------------------------------------
# FORMAL PROOFS
# ---------------------------------------------------------------------------
# SymbiYosys proofs at small sizes, one harness per folder in dv/formal; any result but PASS fails.
formal:
	BUILD=$(BUILD) JOBS=$(JOBS) dv/scripts/run_formal.sh

# ---------------------------------------------------------------------------
# COVERAGE
# ---------------------------------------------------------------------------
# Every unit and top-level line, once, on builds with line, branch and user coverage, merged and checked
# against 90 % per unit and overall, every cover point hit and every exclusion matched. A failing test
# fails the target, and so does a line that left no data, except a listed known failure (a failing run
# writes no data).
COV_BUILD := $(BUILD)/coverage

coverage:
	@rm -rf $(COV_BUILD)
	@mkdir -p $(COV_BUILD)
	@status=0; \
	$(MAKE) --no-print-directory run-all RUN_BUILD=$(COV_BUILD) RUN_COV=1 || status=1; \
	start=$$(date +%s); \
	python3 dv/coverage/cov_report.py --build $(COV_BUILD) --check-inputs || status=1; \
	verilator_coverage --write $(COV_BUILD)/merged.dat $(COV_BUILD)/unit/*/*.dat $(COV_BUILD)/top/*.dat || status=1; \
	verilator_coverage --annotate $(COV_BUILD)/annotated $(COV_BUILD)/merged.dat >/dev/null || status=1; \
	python3 dv/coverage/cov_report.py --build $(COV_BUILD) --merged $(COV_BUILD)/merged.dat \
	  --exclusions dv/coverage/exclusions.txt || status=1; \
	echo "coverage merge and report: $$(( $$(date +%s) - start )) s"; \
	if [ $$status -ne 0 ]; then echo "FAIL coverage"; fi; \
	exit $$status

clean:
	rm -rf $(BUILD)
