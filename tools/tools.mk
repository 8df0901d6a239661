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

# Proof of each synthesized unit against its RTL
EQUIV_UNIT  := tools/equiv.sh
EQUIV_UNITS := jk_ad jk_sched jk_memif jk_gang jk_ctx jk_pe_lvl

.PHONY: tool-versions
tool-versions:
	@gatesyn --version
	@laypnr -version
	@poppy --version
	@eqcheck --version
	@verilator --version
	@slang --version

# Layout of a synthesized build by the stock flow, checked and proved
PNR_LAYOUT := tools/pnr.sh

# Gate-level testbench on a netlist
GATE_SIM := tools/gate_sim.sh
