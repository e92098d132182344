# Rifted-RDC read channel: lint, tests, elaboration check, synthesis and proofs

SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := ci
MAKEFLAGS += --no-builtin-rules

ROOT := $(patsubst %/,%,$(dir $(abspath $(lastword $(MAKEFILE_LIST)))))
BUILD ?= $(ROOT)/build
override BUILD := $(abspath $(BUILD))
JOBS ?= $(shell nproc)
PYTHON ?= python3

TOP := rft_rdc
LANE := rft_lane
RTL_LIST := rtl/rft_rdc.f
SIM_LIST := rtl/sim.f
SIM_MODELS := $(sort $(wildcard rtl/sim/*.v))
MACROS := $(sort $(basename $(notdir $(wildcard rtl/sim/fake*.v))))

# default build and the lint corners, as lanes/tracks per lane/FIR taps
DEFAULT_PARAMS := NUM_LANES=8 TRACKS_PER_LANE=4 FIR_TAPS=10
LINT_CORNERS := 8/4/10 1/2/8 2/3/10 8/4/14

include $(ROOT)/tools/tools.mk

SIM ?= $(TEAM_SIM)
TEST_TIMEOUT ?= 900
FORMAL_TIMEOUT ?= 600
TESTS ?=

# Verilator runs the same test lists, for coverage. Its warnings are left to
# make lint, but an elaboration $error still stops the build. Verilator
# inlines every task of the testbench module into its one initial block, and
# two settings keep that block cheap to build: gate deduplication is off
# (-fno-dedup), because it compares that block's statements pairwise and
# took a quarter of an hour on it, and dv/tb/verilator.mk compiles the
# block's 20 MB file at -O0, where gcc took minutes at -O1. The rest is
# compiled at -O1, which ran a loop test eight times faster than -O0.
VERILATOR_OPTS := --timing --assert -Wno-fatal -Werror-USERERROR --x-assign unique --x-initial unique \
  -fno-dedup -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0 \
  -MAKEFLAGS -f -MAKEFLAGS $(ROOT)/dv/tb/verilator.mk
SIM_verilator_BUILD := verilator --binary $(VERILATOR_OPTS) -j {jobs} --top-module {top} -F {filelist} \
  {params} {defines} -Mdir {build}/obj -o sim
SIM_verilator_RUN := {build}/obj/sim +verilator+seed+{seed} {plusargs}
SIM_verilator_RANDINIT_BUILD :=
SIM_verilator_RANDINIT_RUN := +verilator+rand+reset+2
SIM_verilator_FAIL := ^(\[\d+\] )?%(Error|Fatal)

ifeq ($(SIM),$(TEAM_SIM))
TEST_OUT := $(BUILD)/tests
else
TEST_OUT := $(BUILD)/tests-$(SIM)
endif

# Every command that a target needs must be on PATH, or the target fails.
require = $(foreach tool,$(1),$(if $(shell command -v $(tool)),,$(error $(tool) is not on PATH, so this target cannot run)))

.PHONY: ci check-tools lint lint-format lint-rtl lint-tb lint-sw filelist filelist-check test test-all lock ber elab synth synth-lane formal mutants mutants-equiv clean versions

# Each stage runs whatever the ones before it gave, and the test summary is
# repeated as the last line.
ci:
	@mkdir -p $(BUILD)/ci
	@status=0; times=""; \
	for target in lint elab test coverage formal mutants; do \
	  start=$$SECONDS; \
	  if $(MAKE) --no-print-directory -k $$target 2>&1 | tee $(BUILD)/ci/$$target.log; then result=ok; else result=FAILED; status=1; fi; \
	  times="$$times$$(printf '%-6s %5d s  %s' $$target $$((SECONDS - start)) $$result)\n"; \
	done; \
	printf "ci stage times:\n$$times"; \
	summary=$$(grep -E '^[0-9]+ passed, [0-9]+ failed$$' $(BUILD)/ci/test.log | tail -1); \
	echo "$${summary:-0 passed, 1 failed}"; \
	exit $$status

check-tools:
	$(call require,$(TEAM_TOOLS) verilator slang sby verible-verilog-format shuf $(PYTHON))
	@echo "check-tools: $(TEAM_TOOLS) verilator slang sby verible-verilog-format are on PATH"

# ---------------------------------------------------------------- file lists

filelist:
	@{ echo '// Shipped RTL of $(TOP), written by make filelist'; \
	  echo '+incdir+include'; \
	  cd rtl && find . -name '*.v' -not -path './sim/*' | sed 's#^\./##' | LC_ALL=C sort; \
	} > $(RTL_LIST)
	@{ echo '// ASAP7 macro models, simulation only, written by make filelist'; \
	  cd rtl && find sim -name '*.v' | LC_ALL=C sort; \
	} > $(SIM_LIST)
	@echo "wrote $(RTL_LIST) and $(SIM_LIST)"

filelist-check:
	@listed() { grep -v '^\s*\(//\|+\|-\|$$\)' "$$1" | sed 's#^#rtl/#' | LC_ALL=C sort; }; \
	found_rtl=$$(find rtl -name '*.v' -not -path 'rtl/sim/*' | LC_ALL=C sort); \
	found_sim=$$(find rtl/sim -name '*.v' | LC_ALL=C sort); \
	if [ "$$(listed $(RTL_LIST))" != "$$found_rtl" ] || [ "$$(listed $(SIM_LIST))" != "$$found_sim" ]; then \
	  echo "filelist-check: the file lists differ from the tree (run make filelist):"; \
	  diff <(listed $(RTL_LIST); listed $(SIM_LIST)) <(echo "$$found_rtl"; echo "$$found_sim") || true; \
	  exit 1; \
	fi
	@echo "filelist-check: $(RTL_LIST) and $(SIM_LIST) match the tree"

# ---------------------------------------------------------------------- lint

lint: filelist-check lint-format lint-rtl lint-tb lint-sw

# Every Verilog and SystemVerilog file must be as the formatter writes it.
lint-format:
	$(call require,verible-verilog-format)
	@status=0; \
	for file in $$(find rtl dv -name '*.v' -o -name '*.vh' -o -name '*.sv' -o -name '*.svh' | LC_ALL=C sort); do \
	  verible-verilog-format --verify $$file > /dev/null 2>&1 || { echo "lint FAIL: $$file is not formatted"; status=1; }; \
	done; \
	[ $$status -eq 0 ] && echo "lint ok: every source is formatted"; \
	exit $$status

# Shared include files declare more than any one module uses, so each of
# their names is waived for UNUSEDPARAM (see dv/lint/verilator.vlt).
$(BUILD)/lint/include_params.vlt: $(wildcard rtl/include/*.vh)
	@mkdir -p $(@D)
	@{ echo '`verilator_config'; \
	  sed -nE "s/^\s*localparam\b[^=]*\b([A-Za-z_][A-Za-z0-9_]*)\s*=.*/lint_off -rule UNUSEDPARAM -file \"*\" -match \"*'\1'\"/p" $^; \
	} > $@

# The corners run side by side; each one writes its own logs and result.
lint-rtl: $(BUILD)/lint/include_params.vlt
	$(call require,verilator slang)
	@for corner in $(LINT_CORNERS); do \
	  IFS=/ read -r lanes tracks taps <<< "$$corner"; \
	  log=$(BUILD)/lint/$${lanes}_$${tracks}_$${taps}; \
	  rm -f $$log.*; \
	  ( verilator --lint-only -Wall --top-module $(TOP) $(BUILD)/lint/include_params.vlt dv/lint/verilator.vlt \
	      -F $(RTL_LIST) -F $(SIM_LIST) -GNUM_LANES=$$lanes -GTRACKS_PER_LANE=$$tracks -GFIR_TAPS=$$taps \
	      > $$log.verilator.log 2>&1 && touch $$log.verilator.ok ) & \
	  ( slang -f dv/lint/slang.args --top $(TOP) -F $(RTL_LIST) -F $(SIM_LIST) \
	      -G NUM_LANES=$$lanes -G TRACKS_PER_LANE=$$tracks -G FIR_TAPS=$$taps \
	      > $$log.slang.log 2>&1 && touch $$log.slang.ok ) & \
	done; \
	wait; \
	status=0; \
	for corner in $(LINT_CORNERS); do \
	  IFS=/ read -r lanes tracks taps <<< "$$corner"; \
	  log=$(BUILD)/lint/$${lanes}_$${tracks}_$${taps}; \
	  for tool in verilator slang; do \
	    if [ -e $$log.$$tool.ok ]; then \
	      echo "lint ok: $$tool $(TOP) $$corner"; \
	    else \
	      echo "lint FAIL: $$tool $(TOP) $$corner"; grep -v '^ ' $$log.$$tool.log | head -40; status=1; \
	    fi; \
	  done; \
	done; \
	exit $$status

lint-tb:
	$(call require,slang)
	$(PYTHON) dv/run_tests.py --lint --all

# The C register header must compile on its own and agree with the RTL map.
lint-sw:
	$(call require,gcc $(PYTHON))
	gcc -std=c99 -Wall -Wextra -Werror -fsyntax-only -x c sw/include/rft_rdc_regs.h
	$(PYTHON) sw/check_header.py

# --------------------------------------------------------------------- tests

# Without TESTS the model's own tests run first
test:
	$(call require,$(SIM))
	$(if $(strip $(TESTS)),,$(PYTHON) -m pytest -q -p no:cacheprovider dv/model)
	$(PYTHON) dv/run_tests.py --out $(TEST_OUT) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(TESTS)

test-all:
	$(call require,$(SIM))
	$(PYTHON) dv/run_tests.py --out $(TEST_OUT) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --all

# Every top-level test that is not tagged slow, in Verilator, into
# build/tests-verilator. Tests with the same parameters share one build.
VLT_BUILD_JOBS ?= 2
VLT_BUILD_TIMEOUT ?= 1800
# The -O0 build runs the long tests (ber_short_l1) slower than the team
# simulator, so each step gets twice the time of TEST_TIMEOUT.
VLT_TEST_TIMEOUT ?= 1800
VLT_ENV = RFT_SIM_BUILD='$(SIM_verilator_BUILD)' RFT_SIM_RUN='$(SIM_verilator_RUN)' \
  RFT_SIM_RANDINIT_BUILD='$(SIM_verilator_RANDINIT_BUILD)' RFT_SIM_RANDINIT_RUN='$(SIM_verilator_RANDINIT_RUN)' \
  RFT_SIM_FAIL='$(SIM_verilator_FAIL)'

.PHONY: test-verilator
test-verilator:
	$(call require,verilator)
	$(VLT_ENV) $(PYTHON) dv/run_tests.py --out $(BUILD)/tests-verilator --jobs $(JOBS) \
	  --build-jobs $(VLT_BUILD_JOBS) --build-timeout $(VLT_BUILD_TIMEOUT) --timeout $(VLT_TEST_TIMEOUT) \
	  --top rft_tb_top $(TESTS)

# Line and branch coverage of the shipped RTL and the cover points, over every
# top-level test that is not tagged slow, in every build that the lists use,
# from builds with coverage on. The report is printed even when a test fails,
# and the target then fails, because a test that stops on an error leaves no
# coverage data. dv/cov_report.py prints the table per unit and fails below
# 90% of lines or branches of the whole design, and on any cover bin that is
# missed and not in the test plan's exclusion list.
COV_OUT := $(BUILD)/coverage
COV_BIN_EXCLUSIONS := dv/tests/cover_excluded.txt
# shipped files left out of the figures, each for its reason in
# doc/verification.rst: the generated constant table, whose lines are table
# entries, and the RAM tiling functions, which run only during elaboration
COV_EXCLUDE := rtl/lane/rft_stat_tables.v rtl/include/rft_ram_tiling.vh
SIM_coverage_BUILD := $(SIM_verilator_BUILD) --coverage-line --coverage-user $(ROOT)/dv/lint/verilator.vlt
COV_ENV = RFT_SIM_BUILD='$(SIM_coverage_BUILD)' RFT_SIM_RUN='$(SIM_verilator_RUN)' \
  RFT_SIM_RANDINIT_BUILD='$(SIM_verilator_RANDINIT_BUILD)' RFT_SIM_RANDINIT_RUN='$(SIM_verilator_RANDINIT_RUN)' \
  RFT_SIM_FAIL='$(SIM_verilator_FAIL)'

.PHONY: coverage
coverage:
	$(call require,verilator verilator_coverage $(PYTHON))
	@rm -rf $(COV_OUT) && mkdir -p $(COV_OUT)
	@$(if $(TESTS),echo "coverage: the tests named",echo "coverage: every top-level test that is not tagged slow," \
	  "$$($(PYTHON) dv/run_tests.py --list --top rft_tb_top | wc -l) tests")
	@status=0; $(COV_ENV) $(PYTHON) dv/run_tests.py --out $(COV_OUT)/tests --jobs $(JOBS) \
	  --build-jobs $(VLT_BUILD_JOBS) --build-timeout $(VLT_BUILD_TIMEOUT) --timeout $(VLT_TEST_TIMEOUT) \
	  --top rft_tb_top $(TESTS) || status=$$?; echo $$status > $(COV_OUT)/tests.status
	@data=$$(find $(COV_OUT)/tests -name coverage.dat -not -path '*/_build/*' | LC_ALL=C sort); \
	if [ -z "$$data" ]; then echo "coverage FAIL: no test left coverage data"; exit 1; fi; \
	echo "coverage: merging the data of $$(echo "$$data" | wc -l) tests"; \
	verilator_coverage --write $(COV_OUT)/merged.dat $$data
	verilator_coverage --write-info $(COV_OUT)/merged.info $(COV_OUT)/merged.dat
	verilator_coverage --annotate $(COV_OUT)/annotated --annotate-min 1 $(COV_OUT)/merged.dat > /dev/null
	$(PYTHON) dv/cov_report.py --dat $(COV_OUT)/merged.dat --exclude $(COV_EXCLUDE) \
	  --bin-exclusions $(COV_BIN_EXCLUSIONS) --out $(COV_OUT)/report.txt
	@if [ "$$(cat $(COV_OUT)/tests.status)" != 0 ]; then \
	  echo "coverage FAIL: a test failed above, so the figures lack its data"; exit 1; fi

# Lock within 150 bits of the preamble at +1% and -1% at 20, 50 and 80 Mb/s,
# measured on every track of the lock and gain tests at three seeds each, and
# on the reference channel at 80 Mb/s and -1%, also with DC offsets and a late
# sector start, the worst seeds found on the reference and sampled-target
# channels at -1% and +1%, and the worst figure of each test and rate
LOCK_BASES := lock_20 lock_50 lock_80 lock_default_20 lock_default_50 lock_default_80 gain_p6 gain_m6 \
  lock_ref80
LOCK_DC_SEEDS := 1001 1002 1083 1157 1256 1267 1268
LOCK_WORST := lock_ref80_dc_default lock_ref80_dc_default_1035 lock_ref80_fast_dc_1060 lock_ref80_fast_dc_default_1004 \
  lock_ref80_fast_default_1002 lock_ref80_fast_dc_1024 lock_ref80_fast_dc_default_1002 \
  lock_sampled80_dc_1009 lock_sampled80_fast_dc_1283 lock_sampled80_fast_dc_default_1020 \
  lock_sampled80_fast_dc_default_1008
LOCK_TESTS := $(foreach test,$(LOCK_BASES),$(test) $(test)_s2 $(test)_s3) \
  $(addprefix lock_ref80_dc_,$(LOCK_DC_SEEDS)) $(LOCK_WORST)

lock:
	$(call require,$(SIM))
	-$(PYTHON) dv/run_tests.py --out $(TEST_OUT) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(LOCK_TESTS)
	$(PYTHON) dv/model/check_loops.py --summary $(TEST_OUT) $(LOCK_TESTS)

# Error rate. ber-cal searches the jitter (the other impairments fixed) at
# which the floating-point model of the learned detector reads 1e-3 within
# 15%, from fixed seeds, and writes it to the build folder. ber runs the two
# full lists at that setting, then the report with the Euclidean mode, the
# data-dependent gain and the rate per reliability value.
BER_RUNS := ber_full_l1 ber_full_euclid_l1
BER_SETTING := $(BUILD)/ber_setting.txt

.PHONY: ber-cal
ber-cal:
	$(call require,$(SIM))
	@mkdir -p $(BUILD)
	$(PYTHON) dv/model/ber_cal.py --out $(TEST_OUT) --setting $(BER_SETTING) --timeout $(TEST_TIMEOUT)

$(BER_SETTING):
	$(MAKE) --no-print-directory ber-cal

ber: $(BER_SETTING)
	$(call require,$(SIM))
	@for run in $(BER_RUNS); do mkdir -p $(TEST_OUT)/$$run; cp $(BER_SETTING) $(TEST_OUT)/$$run/ber_setting.txt; done
	-$(PYTHON) dv/run_tests.py --out $(TEST_OUT) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(BER_RUNS)
	$(PYTHON) dv/model/ber.py --dir $(TEST_OUT)/ber_full_l1 --euclid-dir $(TEST_OUT)/ber_full_euclid_l1 \
	  --setting $(BER_SETTING) --reliability --gain --jobs $(JOBS)

# Servo position accuracy outside CI: 500 frames of each head at 1, 4 and
# 12 m/s in both directions, the LPOS runs and the full speed ramp, each
# against the floating-point demodulator on the same samples
SERVO_ACC_TESTS := srv_acc_f1_l1 srv_acc_r1_l1 srv_acc_f4_l1 srv_acc_r4_l1 srv_acc_f12_l1 \
  srv_acc_r12_l1 srv_acc_lpos_f_l1 srv_acc_lpos_r_l1 srv_ramp_full_l1

.PHONY: servo-accuracy
servo-accuracy:
	$(call require,$(SIM))
	-$(PYTHON) dv/run_tests.py --out $(TEST_OUT) --jobs $(JOBS) --timeout $(TEST_TIMEOUT) $(SERVO_ACC_TESTS)
	$(PYTHON) dv/model/servo_accuracy.py --dir $(addprefix $(TEST_OUT)/,$(SERVO_ACC_TESTS))

ber-cal: export RFT_SIM_BUILD = $(SIM_$(SIM)_BUILD)
ber-cal: export RFT_SIM_RUN = $(SIM_$(SIM)_RUN)
ber-cal: export RFT_SIM_RANDINIT_BUILD = $(SIM_$(SIM)_RANDINIT_BUILD)
ber-cal: export RFT_SIM_RANDINIT_RUN = $(SIM_$(SIM)_RANDINIT_RUN)
ber-cal: export RFT_SIM_FAIL = $(SIM_$(SIM)_FAIL)

test test-all lock ber mutants servo-accuracy: export RFT_SIM_BUILD = $(SIM_$(SIM)_BUILD)
test test-all lock ber mutants servo-accuracy: export RFT_SIM_RUN = $(SIM_$(SIM)_RUN)
test test-all lock ber mutants servo-accuracy: export RFT_SIM_RANDINIT_BUILD = $(SIM_$(SIM)_RANDINIT_BUILD)
test test-all lock ber mutants servo-accuracy: export RFT_SIM_RANDINIT_RUN = $(SIM_$(SIM)_RANDINIT_RUN)
test test-all lock ber mutants servo-accuracy: export RFT_SIM_FAIL = $(SIM_$(SIM)_FAIL)

# ------------------------------------------------------- synthesis and proofs

elab:
	$(call require,$(TEAM_TOOLS))
	@mkdir -p $(BUILD)/elab
	@echo "elab: $(TOP) from $(RTL_LIST)"
	@$(ELAB_CMD) > $(BUILD)/elab/elab.log 2>&1 || { cat $(BUILD)/elab/elab.log; exit 1; }
	@grep -v '^generated-by' $(BUILD)/elab/elab.log || true
	@echo "elab ok: $(TOP) has no latch, loop, undriven or multiply driven net"

synth:
	$(call require,$(TEAM_TOOLS))
	@mkdir -p $(BUILD)/synth
	$(SYNTH_CMD) $(BUILD)/synth $(TOP) $(RTL_LIST) syn/constraints.sdc $(DEFAULT_PARAMS) > $(BUILD)/synth/synth.log 2>&1 \
	  || { tail -30 $(BUILD)/synth/synth.log; exit 1; }
	$(SYNTH_REPORT) --dir $(BUILD)/synth --top $(TOP) --lanes 8 --tracks 32 --budget syn/budget.tsv

synth-lane:
	$(call require,$(TEAM_TOOLS))
	@mkdir -p $(BUILD)/synth-lane
	$(SYNTH_CMD) $(BUILD)/synth-lane $(LANE) $(RTL_LIST) syn/constraints.sdc TRACKS_PER_LANE=4 FIR_TAPS=10 \
	  > $(BUILD)/synth-lane/synth.log 2>&1 || { tail -30 $(BUILD)/synth-lane/synth.log; exit 1; }
	$(SYNTH_REPORT) --dir $(BUILD)/synth-lane --top $(LANE) --lanes 1 --tracks 4 --budget syn/budget.tsv

# A job with tasks runs each task on its own, because one sby call with
# several tasks runs out of file descriptors on the large jobs. Every task
# must end in PASS, except the tasks listed in dv/formal/known.txt, which are
# run and reported but do not fail the target.
formal:
	$(call require,sby)
	@jobs=$$(find dv/formal -name '*.sby' 2>/dev/null | LC_ALL=C sort); \
	if [ -z "$$jobs" ]; then echo "formal FAIL: no proof job in dv/formal"; exit 1; fi; \
	mkdir -p $(BUILD)/formal; \
	: > $(BUILD)/formal/runs.txt; \
	for job in $$jobs; do \
	  name=$$(basename $$job .sby); \
	  tasks=$$(sby --dumptasks $$job); \
	  if [ -z "$$tasks" ]; then echo "$$job $$name -" >> $(BUILD)/formal/runs.txt; \
	  else for task in $$tasks; do echo "$$job $${name}_$$task $$task" >> $(BUILD)/formal/runs.txt; done; fi; \
	done; \
	known=$$(grep -v '^#' dv/formal/known.txt 2>/dev/null | awk '{print $$1}' || true); \
	run() { job=$$1; dir=$(BUILD)/formal/$$2; task=$$3; [ "$$task" = - ] && task=; \
	  rm -rf $$dir; start=$$SECONDS; \
	  timeout $(FORMAL_TIMEOUT) sby -f -d $$dir $$job $$task > $$dir.log 2>&1 || true; \
	  result=$$(cat $$dir/status 2>/dev/null | awk '{print $$1}'); result=$${result:-ERROR}; \
	  line="$$2 $$result $$((SECONDS - start)) s"; \
	  if echo "$$known" | grep -qx "$$2"; then echo "formal known: $$line"; \
	  elif [ "$$result" = PASS ]; then echo "formal ok: $$line"; \
	  else echo "formal FAIL: $$line"; fi; }; \
	start=$$SECONDS; \
	while read -r job dir task; do run $$job $$dir $$task & \
	  while [ $$(jobs -r | wc -l) -ge $(JOBS) ]; do wait -n; done; \
	done < $(BUILD)/formal/runs.txt > $(BUILD)/formal/summary.txt; wait; \
	grep -v '^formal ok' $(BUILD)/formal/summary.txt || true; \
	for dir in $$(grep '^formal FAIL' $(BUILD)/formal/summary.txt | awk '{print $$3}'); do \
	  echo "--- $$dir"; tail -20 $(BUILD)/formal/$$dir.log; done; \
	total=$$(wc -l < $(BUILD)/formal/runs.txt); \
	passed=$$(grep -c '^formal ok' $(BUILD)/formal/summary.txt || true); \
	listed=$$(grep -c '^formal known' $(BUILD)/formal/summary.txt || true); \
	echo "formal: $$passed of $$total proof tasks passed, $$listed known, in $$((SECONDS - start)) s"; \
	[ $$((passed + listed)) -eq "$$total" ]

# The whole fault table: every row with a test runs it on a copy with the
# fault, every equivalent row reruns its proofs, and the waived rows are
# listed. MUTANTS="M045 M046" runs only those rows. Each row works in its own
# folder of build/mutants. Each test step has MUTANT_TIMEOUT seconds, well
# above the slowest of the table's tests, so that a fault that stalls the
# simulation costs little, and each proof file has EQUIV_TIMEOUT seconds.
MUTANTS ?=
MUTANT_TIMEOUT ?= 300

mutants:
	$(call require,$(SIM) yosys yosys-abc eqy sby)
	TMPDIR=/tmp $(PYTHON) dv/mutants/run.py --out $(BUILD)/mutants --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) \
	  --equiv-timeout $(EQUIV_TIMEOUT) $(MUTANTS)

# The proof of every equivalent row of the fault table on this tree, or of the
# rows named in MUTANTS, one row per job, each in its own folder of
# build/mutants-equiv
EQUIV_TIMEOUT ?= 1200

mutants-equiv:
	$(call require,yosys yosys-abc eqy sby)
	TMPDIR=/tmp $(PYTHON) dv/mutants/equiv.py $(if $(strip $(MUTANTS)),$(MUTANTS),--all) \
	  --out $(BUILD)/mutants-equiv --jobs $(JOBS) --timeout $(EQUIV_TIMEOUT)

# -------------------------------------------------------------------- layout

# One lane with its shared control, the reduced size that the layout, its
# equivalence check and the gate-level simulation take
LAYOUT_PARAMS := NUM_LANES=1 TRACKS_PER_LANE=4 FIR_TAPS=10
LAYOUT_DIR := $(BUILD)/pnr
LAYOUT_NETLIST := $(LAYOUT_DIR)/synth/netlist.v
LAYOUT_DESIGN := asap7/rft_rdc_l1/base
LAYOUT_RESULTS := $(LAYOUT_DIR)/flow/results/$(LAYOUT_DESIGN)
LAYOUT_DONE := $(LAYOUT_DIR)/flow.done
RTL_SOURCES := $(shell find rtl -name '*.v' -not -path 'rtl/sim/*') $(wildcard rtl/include/*.vh)

.PHONY: pnr eqcheck netlist-sim

$(LAYOUT_NETLIST): $(RTL_SOURCES) $(RTL_LIST) syn/constraints.sdc tools/synth.tcl
	$(call require,$(LAYOUT_TOOLS))
	rm -rf $(@D)
	mkdir -p $(@D)
	$(call LAYOUT_SYNTH_CMD,$(@D)/stages) $(@D) $(TOP) $(RTL_LIST) syn/constraints.sdc $(LAYOUT_PARAMS) \
	  > $(@D)/synth.log 2>&1 || { tail -30 $(@D)/synth.log; exit 1; }

$(LAYOUT_DONE): $(LAYOUT_NETLIST) syn/layout.mk syn/constraints.sdc $(wildcard syn/*.tcl)
	rm -rf $(LAYOUT_DIR)/flow $@
	mkdir -p $(LAYOUT_DIR)/flow
	cd $(LAYOUT_DIR)/flow && $(LAYOUT_FLOW_CMD) DESIGN_CONFIG=$(ROOT)/syn/layout.mk WORK_HOME=$(LAYOUT_DIR)/flow \
	  SYNTH_NETLIST_FILES=$(LAYOUT_NETLIST) > $(LAYOUT_DIR)/flow.log 2>&1 || { tail -30 $(LAYOUT_DIR)/flow.log; exit 1; }
	touch $@

pnr: $(LAYOUT_DONE)
	$(PYTHON) syn/layout_report.py --flow $(LAYOUT_DIR)/flow --design $(LAYOUT_DESIGN) --out $(LAYOUT_DIR)/summary.txt

# The equivalence checker refuses inputs in its own folder and paths through
# links, so the netlist, the reference and the stages are copied one folder
# below it. Only its exit code 0 passes.
EQ_DIR := $(LAYOUT_DIR)/equivalence

eqcheck: $(LAYOUT_DONE)
	$(call require,$(EQ_TOOLS))
	rm -rf $(EQ_DIR)
	mkdir -p $(EQ_DIR)/in
	cp $(LAYOUT_RESULTS)/6_final.v $(EQ_DIR)/in/net.v
	cp -r $(LAYOUT_DIR)/synth/stages $(EQ_DIR)/in/stages
	$(call EQ_REF_CMD,$(TOP),$(EQ_LIBS),$(EQ_DIR)/in/ref.v,$(LAYOUT_PARAMS)) > $(EQ_DIR)/ref.log 2>&1 \
	  || { tail -30 $(EQ_DIR)/ref.log; exit 1; }
	$(call EQ_JOB,$(EQ_DIR))
	@cd $(EQ_DIR) && if $(EQ_CMD) job.yaml > equivalence.log 2>&1; then \
	  tail -5 equivalence.log; echo "equivalence ok: the routed netlist of $(TOP) ($(LAYOUT_PARAMS)) equals its RTL"; \
	else status=$$?; tail -30 equivalence.log; echo "equivalence FAIL: exit $$status (only 0 passes)"; exit 1; fi

# The synthesized netlist of the layout build runs the top-level test
# basic_l1 from unknown register values, with the testbench's probes of
# internal streams left out, so the model checks the output stream. The
# stand-in rft_rdc of dv/tb/gate also fails the run if a control output is
# unknown in any cycle after reset.
NETLIST_SIM_DIR := $(BUILD)/netlist-sim
NETLIST_SIM_TEST := basic_l1
NETLIST_SIM_ARGS := -GNUM_LANES=1 +test=basic +seed=1

netlist-sim: $(LAYOUT_NETLIST)
	$(call require,$(TEAM_SIM) $(PYTHON))
	rm -rf $(NETLIST_SIM_DIR)
	mkdir -p $(NETLIST_SIM_DIR)/$(NETLIST_SIM_TEST)
	sed -E 's/^module rft_rdc\b/module rft_rdc_gates/' $(LAYOUT_NETLIST) > $(NETLIST_SIM_DIR)/netlist.v
	{ printf '%s\n' $(NETLIST_SIM_CELLS) $(NETLIST_SIM_DIR)/netlist.v; echo "-F $(ROOT)/dv/tb/gate/tb.f"; } \
	  > $(NETLIST_SIM_DIR)/files.f
	@dir=$(NETLIST_SIM_DIR)/$(NETLIST_SIM_TEST); cd $$dir; \
	status=0; $(NETLIST_SIM_CMD) -f $(NETLIST_SIM_DIR)/files.f $(NETLIST_SIM_ARGS) +casedir=$$dir > sim.log 2>&1 || status=$$?; \
	problems=""; \
	[ $$status -eq 0 ] || problems="$$problems simulator exit $$status;"; \
	grep -q '^TEST PASSED' sim.log || problems="$$problems no TEST PASSED line;"; \
	! grep -q 'TEST FAILED' sim.log || problems="$$problems TEST FAILED;"; \
	! grep -Eq '$(SIM_$(TEAM_SIM)_FAIL)' sim.log || problems="$$problems errors in sim.log;"; \
	grep -q '^GATE-LEVEL: control outputs known' sim.log || problems="$$problems no reset check;"; \
	$(PYTHON) $(ROOT)/dv/model/check_streams.py --dir $$dir > post.log 2>&1 || problems="$$problems model check failed (post.log);"; \
	grep -E '^(TEST PASSED|GATE-LEVEL)' sim.log || true; \
	if [ -z "$$problems" ]; then echo "netlist-sim ok: $(NETLIST_SIM_TEST) on the netlist ($(LAYOUT_PARAMS))"; \
	else grep -E '$(SIM_$(TEAM_SIM)_FAIL)|TEST FAILED' sim.log | head -20; tail -5 post.log; \
	  echo "netlist-sim FAIL: $(NETLIST_SIM_TEST):$$problems see $$dir"; exit 1; fi

# --------------------------------------------------------------------- other

versions:
	@$(TOOL_VERSIONS); verilator --version; slang --version; sby --version

clean:
	rm -rf $(BUILD)
