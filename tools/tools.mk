# =============================================================================
# tools.mk
# Commands of the team's simulator and synthesis tool
# =============================================================================

# Simulator run by the test target beside Verilator
SIM_NAME   := poppy
SIM_RUNNER := tools/run_test.sh

# Design rule check of each build by the synthesis tool
ELAB := $(PYTHON) tools/elab.py

# One unit, or the top, at the ASAP7 slow corner
SYNTH_UNIT := tools/synth.sh

.PHONY: tool-versions
tool-versions:
	@gatesyn --version
	@laypnr -version
	@poppy --version
	@eqcheck --version
	@verilator --version
	@slang --version
