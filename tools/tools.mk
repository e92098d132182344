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
