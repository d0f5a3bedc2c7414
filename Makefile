# Zermatt-DSP build targets

PYTHON ?= python3
BUILDS ?= main small mid default
JOBS ?= $(shell nproc)
P64_JOBS ?= 2
PYTEST_ARGS ?=
MUTANT_ARGS ?=
BUILD_DIR := build
TOP := zm_top

.PHONY: all lint lint-format test test-p64 test-sizes test-p64-top speed elab clean

all: lint test elab

# Each build is linted by its own pair of rules, so make -j runs them side
# by side and the long P=64 lint overlaps the others.
LINT_RULES := lint-format $(foreach b,$(BUILDS),lint-verilator-$(b) lint-slang-$(b) lint-checkers-$(b))

lint: $(LINT_RULES)
	@echo "lint: passed"

lint-verilator-%:
	@echo "lint: verilator $*"
	@verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -F rtl/build_$*.f

lint-slang-%:
	@echo "lint: slang $*"
	@slang --quiet -Werror --top $(TOP) -F rtl/build_$*.f

# The bound checkers are linted with the build they bind into, so a port
# or net name that resolves to nothing in a bound scope (an implicit net)
# fails here.
lint-checkers-%:
	@echo "lint: verilator and slang $* with its checkers"
	@verilator --lint-only -Wall --top-module $(TOP) rtl/lint/verilator.vlt -F rtl/build_$*.f -F rtl/zm_sva.f
	@slang --quiet -Werror --top $(TOP) -F rtl/build_$*.f -F rtl/zm_sva.f

# The P=64 verilation peaks near 7 GB, so its two lint runs take turns.
lint-checkers-default: lint-verilator-default

# Every Verilog and SystemVerilog source must be left unchanged by the
# Verible formatter with its default options
FORMAT_SOURCES = $(sort $(shell find rtl dv -name '*.v' -o -name '*.sv' -o -name '*.vh'))

lint-format:
	@echo "lint: verible-verilog-format"
	@command -v verible-verilog-format > /dev/null || { echo "lint: verible-verilog-format not found"; exit 1; }
	@failed=0; for file in $(FORMAT_SOURCES); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "lint: $$file needs formatting"; failed=1; }; \
	done; \
	if [ $$failed -ne 0 ]; then echo "lint: run verible-verilog-format --inplace on the files above"; exit 1; fi

# Yosys reads the main build; lint reads every build, and make elab-<build>
# reads another one on its own
ELAB_BUILDS := main

# Every unit output must come straight from a flop of the unit, with no
# logic and no input between, so each unit input is driven by a register
# of its source. Each unit is read alone at the main build's parameters.
UNITS := zm_ctl zm_ingress zm_cdeq zm_tr zm_mimo zm_adapt zm_sync zm_foe zm_cpr zm_demap zm_mon

# outputs that are still formed by logic, listed in the known issues
PORTS_LATE_zm_adapt := ad_rot_re ad_rot_im ad_trk_re ad_trk_im ad_centroid

elab: $(foreach b,$(ELAB_BUILDS),elab-$(b)) $(foreach u,$(UNITS),elab-ports-$(u))
	@echo "elab: passed"

elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab: yosys $*"
	@yosys -q -l $(BUILD_DIR)/elab/$*.log -p "read_slang -F rtl/build_$*.f --top $(TOP); script syn/elab_check.ys"

elab-ports-%:
	@mkdir -p $(BUILD_DIR)/elab
	@echo "elab: registered outputs of $*"
	@yosys -q -l $(BUILD_DIR)/elab/ports_$*.log \
	  -p "read_slang -F rtl/build_main.f --top $*; script syn/port_check.ys; select -assert-none @late $(foreach w,$(PORTS_LATE_$*),w:$(w) %d)" > /dev/null || \
	  { echo "elab: an output of $* is not driven by a flop, see $(BUILD_DIR)/elab/ports_$*.log"; exit 1; }

test:
	$(PYTHON) -m pytest -n $(JOBS) --maxschedchunk 1 -q -m "not p64 and not p64top and not sizes" -k "not SpeedNoProbe and not SpeedSimulator" $(PYTEST_ARGS) dv/tests

# the tests on the P=64 build of zm_cdeq, the longest unit to compile, outside CI
test-p64:
	$(PYTHON) -m pytest -n $(P64_JOBS) -q -m p64 $(PYTEST_ARGS) dv/tests

# the top-level smoke test of the P=4 and P=16 builds, outside CI
SIZES_JOBS ?= 2
test-sizes:
	$(PYTHON) -m pytest -n $(SIZES_JOBS) -q -m sizes $(PYTEST_ARGS) dv/tests

# the P=64 top-level smoke test, run once by CI beside the test step because
# its build alone takes about 1,200 s of CPU
test-p64-top:
	$(PYTHON) -m pytest -q -m p64top $(PYTEST_ARGS) dv/tests

# simulated beats per second of the P=8 top level
speed:
	$(PYTHON) -m pytest -q -s -m speed dv/tests/test_top_smoke.py

clean:
	rm -rf $(BUILD_DIR)

.PHONY: formal mutants coverage

# line, branch and cover-property coverage of the runs of ZM_COVERAGE=1 make test
COVERAGE_ARGS ?=
coverage:
	$(PYTHON) dv/coverage/report.py $(COVERAGE_ARGS)

formal:
	@mkdir -p $(BUILD_DIR)/formal
	@set -e; for f in dv/formal/*.sby; do \
	  name=$$(basename $$f .sby); \
	  echo "formal: $$name"; \
	  if (cd dv/formal && sby -f $$name.sby --prefix ../../$(BUILD_DIR)/formal/$$name) \
	      > $(BUILD_DIR)/formal/$$name.log 2>&1; then \
	    grep -E "DONE" $(BUILD_DIR)/formal/$$name.log | sed 's/^SBY [0-9:]* /formal: /'; \
	  else \
	    grep -E "DONE|failed|Unreached|Assert failed" $(BUILD_DIR)/formal/$$name.log | tail -20; \
	    echo "formal: $$name failed, see $(BUILD_DIR)/formal/$$name.log"; \
	    exit 1; \
	  fi; \
	done
	@echo "formal: passed"

mutants:
	$(PYTHON) dv/mutants/run.py --jobs $(JOBS) $(MUTANT_ARGS)

.PHONY: targets

targets:
	ZM_RUN_TARGETS=1 $(PYTHON) -m pytest -n 2 -q -s $(PYTEST_ARGS) dv/tests/test_top_targets.py
	ZM_RUN_TARGETS=1 $(PYTHON) -m pytest -q -s $(PYTEST_ARGS) dv/tests/test_top_reconfig.py -k RandomCommits
	ZM_RUN_TARGETS=1 $(PYTHON) -m pytest -n 2 -q -s $(PYTEST_ARGS) dv/tests/test_top_causes.py -k test_top_causes_blind

# output SNR of the float receiver with each loop at its ideal in turn, two
# NumPy processes (ZM_FLOOR_JOBS) per channel
.PHONY: floor

floor:
	ZM_RUN_FLOOR=1 $(PYTHON) -m pytest -q -s $(PYTEST_ARGS) dv/tests/test_float_floor.py

.PHONY: synth

# Synthesize and time every unit of the default build (P=64) and the main
# build (P=8) at the slow corner. SYNTH_BUILDS picks the builds,
# SYNTH_UNITS the units, SYNTH_HIER the units synthesized module by module
# (a unit of more than SYNTH_PART_CELLS cells among them is timed in parts,
# the others whole) and SYNTH_JOBS the units run at once, one per 8 GB of
# memory. zm_ctl and zm_mon are small enough to map flat at every build.
# The longest units are listed first, so that they start first.
SYNTH_BUILDS ?= default main
SYNTH_UNITS ?= zm_cpr zm_cdeq zm_mimo zm_adapt zm_tr zm_ingress zm_sync zm_foe zm_demap zm_mon zm_ctl
SYNTH_HIER ?= zm_cpr zm_cdeq zm_mimo zm_adapt zm_tr zm_ingress zm_sync zm_foe zm_demap
SYNTH_PART_CELLS ?= 1000000
SYNTH_JOBS ?= $(shell awk -v cores=$$(nproc) '/MemTotal/ { n = int($$2 / 8000000); if (n > cores) n = cores; print (n < 1 ? 1 : n) }' /proc/meminfo)
SYNTH_RUNS := $(foreach b,$(SYNTH_BUILDS),$(foreach u,$(SYNTH_UNITS),synth-$(b)-$(u)))

synth:
	@echo "synth: $(words $(SYNTH_RUNS)) runs, $(SYNTH_JOBS) at once"
	@$(MAKE) --no-print-directory -k -j$(SYNTH_JOBS) $(SYNTH_RUNS) || true
	@$(PYTHON) syn/report.py $(BUILD_DIR)/syn "$(SYNTH_BUILDS)" "$(SYNTH_UNITS)"

# One unit of one build, as synth-<build>-<unit>
synth-%:
	@SYNTH_HIER="$(SYNTH_HIER)" SYNTH_PART_CELLS="$(SYNTH_PART_CELLS)" \
	  syn/synth.sh $(firstword $(subst -, ,$*)) $(patsubst $(firstword $(subst -, ,$*))-%,%,$*)

.PHONY: pnr pnr-large gates

# Layout of every unit at the small build's parameters on ASAP7. A unit of
# up to 40,000 cells is laid out whole, and each larger unit by the
# modules that make up most of it (see the README). PNR_UNITS picks the
# layouts and PNR_JOBS the layouts run at once, one per 12 GB of memory,
# each on NUM_CORES threads. Three layouts whose detailed routing takes 10
# to 15 GB (PNR_LARGE) run one after another in one of those slots, and
# the small ones share the rest. The two that take 17 to 21 GB
# (PNR_ALONE) then run alone, on PNR_ALONE_CORES threads.
FLOW_HOME ?= /opt/orfs/flow
PNR_LARGE := zm_cdeq_fft_stage zm_demap zm_mon
PNR_ALONE := zm_adapt_dd zm_cpr_hold
PNR_UNITS ?= $(PNR_LARGE) $(PNR_ALONE) zm_adapt_grad_coef zm_sync_lane zm_ctl \
  zm_cdeq_coef_bin zm_ingress_sample zm_foe_lane zm_cpr_window_phase \
  zm_tr_farrow_lane zm_ingress_lane zm_cpr_dist_pair zm_mimo_dot zm_cpr_dist_lane
PNR_JOBS ?= $(shell awk -v cores=$$(nproc) '/MemTotal/ { n = int($$2 / 12000000); if (n > cores) n = cores; print (n < 1 ? 1 : n) }' /proc/meminfo)
NUM_CORES ?= $(shell echo $$(( $$(nproc) / $(PNR_JOBS) > 0 ? $$(nproc) / $(PNR_JOBS) : 1 )))
PNR_ALONE_CORES ?= $(shell nproc)

pnr:
	@echo "pnr: $(words $(PNR_UNITS)) layouts, $(PNR_JOBS) at once on $(NUM_CORES) threads each, then $(words $(filter $(PNR_ALONE),$(PNR_UNITS))) alone"
	@$(MAKE) --no-print-directory -k -j$(PNR_JOBS) pnr-large $(addprefix pnr-,$(filter-out $(PNR_LARGE) $(PNR_ALONE),$(PNR_UNITS))) || true
	@for unit in $(filter $(PNR_ALONE),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory pnr-$$unit NUM_CORES=$(PNR_ALONE_CORES) || true; \
	done
	@$(PYTHON) syn/pnr/check.py --summary $(CURDIR)/$(BUILD_DIR)/pnr $(PNR_UNITS)

# The large layouts in turn, each judged on its own
pnr-large:
	@for unit in $(filter $(PNR_LARGE),$(PNR_UNITS)); do \
	  $(MAKE) --no-print-directory pnr-$$unit || true; \
	done

# One layout from an empty folder, as pnr-<unit>. The flow's own make is
# started without the flags of this one, because it runs its steps in
# order and stops at the first error, and -j or -k would change both.
pnr-%:
	@out=$(CURDIR)/$(BUILD_DIR)/pnr/$*; \
	rm -rf $$out; mkdir -p $$out; \
	echo "pnr: $* flow, log in $$out/flow.log"; \
	start=$$(date +%s); \
	env -u MAKEFLAGS -u MFLAGS TMPDIR=/tmp make --no-print-directory -C $$out -f $(FLOW_HOME)/Makefile \
	  DESIGN_CONFIG=$(CURDIR)/syn/pnr/config.mk DESIGN_NAME=$* \
	  NUM_CORES=$(NUM_CORES) WORK_HOME=$$out > $$out/flow.log 2>&1 || \
	  { echo "pnr: $* failed: flow stopped after $$(( $$(date +%s) - start )) s, see $$out/flow.log" | tee $$out/verdict.txt; exit 1; }; \
	echo "pnr: $* flow took $$(( $$(date +%s) - start )) s"; \
	$(PYTHON) syn/pnr/check.py $$out $*

# Reset from X of each unit's small-build netlist in Icarus with the ASAP7
# cell models, then the small build's top-level smoke test with each
# netlist in place of its unit's RTL; GATES_UNITS picks the units (all when
# empty), GATES_TOP_UNITS those of the top-level test and GATES_JOBS the
# compile jobs of its builds. zm_adapt takes part in three pieces, each a
# unit/module,module entry that puts the unit's top and those submodules
# in gates (see the verification document, Gate-level smoke test). One
# compile job is the default, because a C++ file of the zm_adapt_hist piece
# alone takes 4.6 GB in the compiler.
GATES_UNITS ?=
GATES_ADAPT_PIECES = \
  zm_adapt/zm_commit_stage,zm_adapt_ops,zm_adapt_blind,zm_adapt_trk,zm_adapt_norm,zm_adapt_matmul,zm_adapt_rot,zm_adapt_dd,zm_adapt_back,zm_adapt_store,zm_adapt_cent,zm_adapt_det \
  zm_adapt/zm_adapt_grad zm_adapt/zm_adapt_hist
GATES_TOP_UNITS ?= zm_ctl zm_ingress zm_cdeq zm_tr zm_mimo zm_sync zm_foe zm_cpr zm_demap zm_mon $(GATES_ADAPT_PIECES)
GATES_JOBS ?= 1
GATES_HIER ?= zm_cpr zm_cdeq zm_mimo zm_adapt
gates:
	SYNTH_HIER="$(GATES_HIER)" syn/synth.sh small $(GATES_UNITS)
	$(PYTHON) dv/gates/xcheck.py $(GATES_UNITS)
	$(PYTHON) dv/gates/top.py --each --jobs $(GATES_JOBS) $(GATES_TOP_UNITS)
	$(MAKE) --no-print-directory gates-blind

# The zm_adapt pieces again in a blind QPSK acquisition, with adaptation on
# and the zm_adapt boundary replayed against its model, on the netlists
# that make gates wrote
GATES_BLIND_UNITS ?= $(GATES_ADAPT_PIECES)
.PHONY: gates-blind
gates-blind:
	$(PYTHON) dv/gates/top.py --each --jobs $(GATES_JOBS) --case top.top_blind:BlindQpsk $(GATES_BLIND_UNITS)
