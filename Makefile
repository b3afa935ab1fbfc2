# Ipatinga-NTB build, lint, test and implementation targets

SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
.DELETE_ON_ERROR:

BUILD_DIR := build
TOP := ipn_top
RTL_LIST := rtl/ipn.f
MACRO_LIST := dv/macros/macros.f
MACROS ?= fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
JOBS ?= $(shell nproc)
TEST_ARGS ?=

# Shipped builds
BUILDS := default no_lut no_doorbell no_read
BUILD_default :=
BUILD_no_lut := LUT_WINDOW_EN=0
BUILD_no_doorbell := DOORBELL_EN=0
BUILD_no_read := READ_PATH_EN=0

# Fail the recipe when a program or an input is missing
need = command -v $(1) >/dev/null || { echo "error: $(1) is not installed" >&2; exit 1; }
need_files = for file in $(1); do \
  test -f $$file || { echo "error: $$file is missing" >&2; exit 1; }; done

.PHONY: all lint lint-style lint-size test elab model synth mutants mutants-ci clean list-builds
all: lint test elab

include tools/flow.mk

list-builds:
	@echo $(BUILDS)

# Lint
lint: $(addprefix lint-,$(BUILDS)) lint-style lint-size

lint-%:
	@test -n "$(filter $*,$(BUILDS))" || { echo "error: no build named $*" >&2; exit 1; }
	@$(call need_files,$(RTL_LIST) $(MACRO_LIST) rtl/lint/verilator.vlt rtl/lint/slang.f)
	@$(call need,verilator)
	@$(call need,slang)
	@mkdir -p $(BUILD_DIR)/lint/$*
	verilator --lint-only -Wall --Mdir $(BUILD_DIR)/lint/$* --top-module $(TOP) \
	  $(addprefix -G,$(BUILD_$*)) rtl/lint/verilator.vlt -f $(RTL_LIST) -f $(MACRO_LIST)
	slang -q -f rtl/lint/slang.f --top $(TOP) $(addprefix -G ,$(BUILD_$*)) \
	  -f $(RTL_LIST) -f $(MACRO_LIST)

RTL_TEXT = $(wildcard rtl/*.v rtl/*.vh)

# Lines of logic per module: outside comments, port lists, declarations and instance
# connections, against the guide of about 600
lint-size:
	@$(call need,python3)
	python3 rtl/lint/logic_lines.py --limit 600 $(wildcard rtl/*.v)

lint-style:
	@$(call need_files,rtl/lint/verible.rules)
	@$(call need,verible-verilog-format)
	@$(call need,verible-verilog-lint)
	@test -n "$(RTL_TEXT)" || { echo "error: no RTL files in rtl/" >&2; exit 1; }
	@status=0; for file in $(RTL_TEXT); do \
	  verible-verilog-format --verify $$file || { echo "$$file: not in verible-verilog-format's layout" >&2; status=1; }; \
	done; exit $$status
	verible-verilog-lint --rules_config rtl/lint/verible.rules $(RTL_TEXT)

# Tests
test:
	@$(call need_files,dv/tests/tests.list dv/tests/known_failures.list)
	@$(call need,python3)
	python3 dv/run_tests.py --jobs $(JOBS) $(TEST_ARGS)

# Self-test of the reference model, and a check that it also compiles as C++
.PHONY: model-test
model-test:
	@$(call need,cc)
	@$(call need,g++)
	@mkdir -p $(BUILD_DIR)
	cc -O2 -Wall -Werror -Idv/model dv/model/test_model.c dv/model/ipn_model.c \
	  -o $(BUILD_DIR)/test_model
	$(BUILD_DIR)/test_model
	g++ -fsyntax-only -Wall -Werror -x c++ dv/model/ipn_model.c

# The same tests under Verilator, each test bench built once
VERILATOR_DIR := $(BUILD_DIR)/verilator

.PHONY: test-verilator coverage
test-verilator:
	@$(call need_files,dv/tests/tests.list dv/tests/known_failures.list)
	@$(call need,verilator)
	@$(call need,python3)
	python3 dv/run_tests.py --simulator verilator --jobs $(JOBS) --builds $(VERILATOR_DIR) \
	  --logs $(BUILD_DIR)/tests-verilator $(TEST_ARGS)

# Line, branch and cover point coverage, merged over every test of every build. Each
# test writes its own coverage.dat, and a missing one fails the report.
COVERAGE_DIR := $(BUILD_DIR)/coverage
COVERAGE_MIN ?= 90

coverage:
	@$(call need_files,dv/tests/tests.list dv/tests/known_failures.list rtl/ipn.f \
	  dv/coverage/coverage.f dv/coverage/exclusions.txt dv/coverage/report.py)
	@$(call need,verilator)
	@$(call need,python3)
	@rm -rf $(COVERAGE_DIR)/tests
	@mkdir -p $(COVERAGE_DIR)
	@status=0; \
	python3 dv/run_tests.py --simulator verilator --coverage --jobs $(JOBS) \
	  --builds $(COVERAGE_DIR)/builds --logs $(COVERAGE_DIR)/tests $(TEST_ARGS) || status=1; \
	python3 dv/coverage/report.py --tests $(COVERAGE_DIR)/tests --minimum $(COVERAGE_MIN) \
	  --results $(COVERAGE_DIR)/tests/results.tsv --uncovered $(COVERAGE_DIR)/uncovered.txt \
	  | tee $(COVERAGE_DIR)/summary.rpt || status=1; \
	exit $$status

# One-way isolation: the same sender against several receivers, the sender's outputs
# compared cycle by cycle. Every run finishes, and compare.py judges runs and traces.
ISO_DIR := $(BUILD_DIR)/isolation
ISO_SEED ?= 1
ISO_JOBS ?= $(JOBS)
# Variants 0 to 7 diverge at cycle 5000, and 8 to 15 at the flip, with reads in flight at the entry
ISO_VARIANTS := 0 1 2 3 4 5 6 7 8 9 10 11 12 13 14 15
ISO_RUNS := $(foreach side,host secure,$(addprefix $(side)_,$(ISO_VARIANTS)))

.PHONY: isolation isolation-runs
isolation:
	@$(call need,python3)
	@rm -rf $(ISO_DIR)
	@mkdir -p $(ISO_DIR)
	@$(MAKE) --no-print-directory -j$(ISO_JOBS) isolation-runs
	python3 dv/iso/compare.py --dir $(ISO_DIR) $(ISO_RUNS)

isolation-runs: $(addprefix $(ISO_DIR)/,$(addsuffix .rc,$(ISO_RUNS)))

iso_plusargs = +x=$(word 1,$(subst _, ,$(1))) +variant=$(word 2,$(subst _, ,$(1))) \
  +trace=$(ISO_DIR)/$(1).trace

$(ISO_DIR)/%.rc:
	@echo "isolation: run $*"
	@nice $(MAKE) --no-print-directory -s sim SIM_FILELIST=dv/iso/tb_iso.f SIM_TOP=tb_iso \
	  SIM_DUT=ipn_top SIM_SEED=$(ISO_SEED) SIM_PLUSARGS='$(call iso_plusargs,$*)' \
	  >$(ISO_DIR)/$*.log 2>&1; echo $$? >$@

# The same runs on more seeds, outside CI. Each seed keeps its folder, and the traces of a
# seed that passes are deleted.
ISO_SEEDS ?= 2 3 4 5 6 7 8 9 10 11

.PHONY: isolation-seeds
isolation-seeds:
	@mkdir -p $(BUILD_DIR)/isolation-seeds
	@status=0; for seed in $(ISO_SEEDS); do \
	  $(MAKE) --no-print-directory isolation ISO_SEED=$$seed ISO_DIR=$(BUILD_DIR)/isolation-seeds/$$seed \
	    >$(BUILD_DIR)/isolation-seeds/$$seed.log 2>&1 \
	    && rm -f $(BUILD_DIR)/isolation-seeds/$$seed/*.trace || status=1; \
	  echo "seed $$seed: $$(tail -n 1 $(BUILD_DIR)/isolation-seeds/$$seed.log)"; \
	done; exit $$status

# Protocol models, outside CI
model:
	@$(call need_files,dv/murphi/run_models.sh)
	bash dv/murphi/run_models.sh

# Mutants
MUTANT_TABLE := dv/mutants/mutants.tsv

mutants:
	@$(call need_files,$(MUTANT_TABLE))
	python3 dv/mutants/run.py --jobs $(JOBS)

# A results table of make test on this tree, whose passes stand for the baseline runs
MUTANT_BASELINE ?=

mutants-ci:
	@$(call need_files,$(MUTANT_TABLE))
	python3 dv/mutants/run.py --jobs $(JOBS) --active-only \
	  $(if $(MUTANT_BASELINE),--baseline $(MUTANT_BASELINE))

# Equivalence proofs of surviving mutants, outside CI
.PHONY: mutants-eqy
mutants-eqy:
	@$(call need_files,$(MUTANT_TABLE))
	@$(call need,eqy)
	python3 dv/mutants/prove.py --jobs $(JOBS)

clean:
	rm -rf $(BUILD_DIR)

# Drive and load of every port of the synthesized netlist, with the constraints that the
# layout times the ports with from clock tree synthesis on
.PHONY: port-check
port-check:
	@$(call need,sta)
	@$(call need_files,$(SYNTH_DIR)/$(TOP).v $(SYNTH_SDC) pnr/port_check.tcl pnr/port_loads.tcl)
	PORT_CHECK_LIBS='$(SYNTH_LIBS) $(SYNTH_MACRO_LIBS)' PORT_CHECK_NETLIST=$(SYNTH_DIR)/$(TOP).v \
	  PORT_CHECK_TOP=$(TOP) PORT_CHECK_SDC=$(SYNTH_SDC) \
	  sta -no_init -exit pnr/port_check.tcl 2>&1 | tee $(SYNTH_DIR)/port_check.log
	@grep -qx "@@ undriven_inputs 0" $(SYNTH_DIR)/port_check.log && \
	  grep -qx "@@ unloaded_outputs 0" $(SYNTH_DIR)/port_check.log || \
	  { echo "error: ports without a driving cell or a load" >&2; exit 1; }

# Performance targets of the requirements, outside CI
.PHONY: perf-throughput perf-throughput-lut perf-latency perf-reconfig perf-read
perf-throughput perf-throughput-lut perf-latency perf-reconfig perf-read: perf-%:
	python3 dv/run_tests.py --jobs 1 --logs $(BUILD_DIR)/perf --only top_perf_$(subst -,_,$*)
	python3 dv/perf_check.py $(BUILD_DIR)/perf/top_perf_$(subst -,_,$*)/sim.log $(subst -,_,$*)

# The reconfiguration target again, with commits that enter, leave and turn one-way mode and
# BAR0 register writes in the traffic
.PHONY: perf-reconfig-oneway
perf-reconfig-oneway:
	python3 dv/run_tests.py --jobs 1 --logs $(BUILD_DIR)/perf --only top_perf_reconfig_oneway
	python3 dv/perf_check.py $(BUILD_DIR)/perf/top_perf_reconfig_oneway/sim.log reconfig

# Unit proofs at small sizes, and the faults planted to show that each property can fail.
# An undecided, interrupted or timed-out proof fails the target.
FORMAL_JOBS ?= $(shell echo $$(( ($(JOBS) + 2) / 3 )))
FORMAL_UNIT_TIMEOUT ?= 900
FORMAL_ONLY ?=

# The sizes are reduced so that two copies of the bridge fit a bounded proof, and the
# structural check of the isolation argument reads the same netlist. The posted queue keeps
# 128 rows, because the egress split needs its row address to hold a whole TLP length in DWs.
FORMAL_SIZES ?= PQ_ROWS=128 PQ_ROW_W=7 PQ_ENTRIES=8 PQ_ENTRY_W=3 INIT_PH=8 INIT_PD=512 \
  NP_QUEUE_DEPTH=4 NPQ_IDX_W=2 INIT_NPH=4 INIT_NPD=4 PIECES=8 PIECE_W=3 GRANULES=32 \
  GRANULE_W=5 CBUF_ROWS=128 CBUF_ROW_W=7 SEGMENTS=4 SEGMENT_W=2 SEG_ADDR_W=3 \
  RAM_FLOP_MAX_BITS=1000000000

.PHONY: formal formal-proofs formal-mutants formal-cone
# The proofs, the faults and the structural check run side by side, each with FORMAL_JOBS
formal:
	@$(MAKE) --no-print-directory -j3 --output-sync=target formal-proofs formal-mutants formal-cone

formal-proofs:
	@$(call need_files,dv/formal/run_proofs.py dv/formal/proofs.tsv)
	@$(call need,python3)
	@$(call need,sby)
	nice python3 dv/formal/run_proofs.py units --jobs $(FORMAL_JOBS) \
	  --timeout $(FORMAL_UNIT_TIMEOUT) --only "$(FORMAL_ONLY)" --out $(BUILD_DIR)/formal/units

formal-mutants:
	@$(call need_files,dv/formal/run_proofs.py dv/formal/proofs.tsv dv/formal/mutants.tsv)
	@$(call need,python3)
	@$(call need,sby)
	nice python3 dv/formal/run_proofs.py mutants --jobs $(FORMAL_JOBS) \
	  --timeout $(FORMAL_UNIT_TIMEOUT) --only "$(FORMAL_ONLY)" --out $(BUILD_DIR)/formal/mutants

# Composition of the isolation proofs along the wiring of the bridge
formal-cone:
	@$(call need_files,dv/formal/run_proofs.py dv/formal/iso_cuts.tsv)
	@$(call need,python3)
	@$(call need,yosys)
	nice python3 dv/formal/run_proofs.py cone --sizes "$(FORMAL_SIZES)" --jobs $(FORMAL_JOBS) \
	  --timeout $(FORMAL_UNIT_TIMEOUT) --out $(BUILD_DIR)/formal/cone

# Isolation proof of one-way mode on two copies of the bridge, bounded, outside CI
FORMAL_SENDERS ?= host,secure
FORMAL_DEPTH ?= 68
FORMAL_REACH_DEPTH ?= 70
FORMAL_PARAMS ?=
FORMAL_ENGINE ?= smtbmc bitwuzla
FORMAL_REACH_ENGINE ?= btor btormc
FORMAL_NAME ?= iso
FORMAL_ISO_JOBS ?= 2
FORMAL_TIMEOUT ?= 1800

.PHONY: formal-iso
formal-iso:
	@$(call need_files,dv/formal/run_proofs.py dv/formal/ipn_iso_harness.sv)
	@$(call need,python3)
	@$(call need,sby)
	nice python3 dv/formal/run_proofs.py iso --senders $(FORMAL_SENDERS) --depth $(FORMAL_DEPTH) \
	  --reach-depth $(FORMAL_REACH_DEPTH) --sizes "$(FORMAL_SIZES)" --params "$(FORMAL_PARAMS)" \
	  --engine "$(FORMAL_ENGINE)" --reach-engine "$(FORMAL_REACH_ENGINE)" --name $(FORMAL_NAME) \
	  --jobs $(FORMAL_ISO_JOBS) --timeout $(FORMAL_TIMEOUT) --out $(BUILD_DIR)/formal
