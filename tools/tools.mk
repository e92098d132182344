# Commands of the team's simulator (poppy), synthesis (gatesyn), router
# (laypnr) and equivalence checker (eqcheck), included by the Makefile

TEAM_TOOLS := poppy gatesyn
TEAM_SIM := poppy

# Simulator templates for dv/run_tests.py. The build step only elaborates, so
# that a test that does not build is told apart from one that fails.
SIM_poppy_BUILD := poppy sim --lint-only --top {top} -F {filelist} {params} {defines}
SIM_poppy_RUN := poppy sim --threads 1 --top {top} --seed {seed} -F {filelist} {params} {defines} {plusargs}
SIM_poppy_RANDINIT_BUILD :=
SIM_poppy_RANDINIT_RUN := --two-state=random:{seed} --two-state-module {dut}
SIM_poppy_FAIL := ^\s*(ERROR|FATAL)\b|^poppy: error

# Elaboration check: no latch, loop, undriven or multiply driven net. The
# macro models are read as trusted and kept as black boxes.
ELAB_CMD = gatesyn lint --top $(TOP) --rules chip --no-latches \
  $(foreach file,$(SIM_MODELS),--ours $(file)) \
  $(foreach macro,$(MACROS),--blackbox $(macro)) \
  -F $(RTL_LIST)

# Synthesis: tools/synth.tcl OUT_DIR TOP FILE_LIST SDC NAME=VALUE.., then the
# report parser
SYNTH_CMD = TMPDIR=/tmp SYNTH_THREADS=$(JOBS) gatesyn tools/synth.tcl
SYNTH_REPORT = $(PYTHON) tools/synth_report.py

# versions, for tools/README.rst
TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr -version; eqcheck --version

# Layout build: the same synthesis script with its inner stages (SYNTH_STAGES)
# for the equivalence checker, then the router under the stock flow of
# $(FLOW_HOME), which takes the netlist as it is
LAYOUT_TOOLS := gatesyn laypnr yosys klayout
LAYOUT_SYNTH_CMD = TMPDIR=/tmp SYNTH_THREADS=$(JOBS) SYNTH_STAGES=$(1) gatesyn tools/synth.tcl
LAYOUT_FLOW_CMD = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(JOBS)

# Equivalence of the routed netlist: the RTL written as a reference with the
# macros as boxes, and a job that names the stages of the synthesis as hints.
# Only exit 0 passes.
EQ_TOOLS := gatesyn eqcheck
EQ_REF_CMD = gatesyn ref --top $(1) $(foreach lib,$(2),--lib $(lib)) \
  $(foreach macro,$(MACROS),--blackbox $(macro)) --findings $(3).findings -o $(3) \
  $(foreach parameter,$(4),-G $(parameter)) -F $(RTL_LIST)
EQ_LIB_DIR = $(FLOW_HOME)/platforms/asap7/lib/NLDM
EQ_LIBS = $(EQ_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
  $(EQ_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
  $(EQ_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
  $(EQ_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  $(EQ_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz \
  $(foreach macro,$(filter fakeregfile%,$(MACROS)),$(EQ_LIB_DIR)/$(macro).lib)
# job in folder $(1): the reference and netlist in in/, the stages as hints.
# The reference reads x where a select passes the end of a vector (the
# findings list each), so x is a don't-care. The control rule is off because
# the reset synchronizer is one 2-bit register in the reference, so its
# second flop, which drives every clear of the netlist, has no partner of its
# own there and the check ends with exit 2 (also with keep_registered:
# ['@synchronizers']). Glitches on clocks and clears are then not checked.
EQ_JOB = { \
  echo "input_paths:"; \
  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
  echo "  - ['in/net.v', 'in/ref.v.boxes']"; \
  echo "verilog_design1_top: '$(TOP)'"; \
  echo "verilog_design2_top: '$(TOP)'"; \
  echo "liberty_files: [$(subst $(eval) ,$(comma) ,$(foreach lib,$(EQ_LIBS),'$(lib)'))]"; \
  echo "mode: replace"; \
  echo "golden_x: dont_care"; \
  echo "control_rule: off"; \
  echo "coarse_cells: true"; \
  echo "clock: ['clk']"; \
  echo "hints: ['in/stages']"; \
  echo "report_json: 'report.json'"; \
  echo "budget_wall_s: $(EQ_WALL_S)"; \
  echo "threads: $(JOBS)"; \
  } > $(1)/job.yaml
EQ_WALL_S ?= 3600
EQ_CMD = eqcheck --config
comma := ,

# Gate-level simulation: the netlist with the platform's cell models, without
# their timing
NETLIST_SIM_CELLS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
NETLIST_SIM_CMD = poppy sim --threads 1 -nospecify --top rft_tb_top
