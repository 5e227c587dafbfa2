# =============================================================================
# tools.mk : commands of the simulator, synthesis and lint tools
# =============================================================================

# Simulator. A compiled design is kept only for a testbench without foreign code.
SIM_CMD       = poppy sim
SIM_ARGS      = --timescale 1ns/1ps --threads 1
SIM_SEED_OPT  = --seed
SIM_TOP_OPT   = --top
SIM_LIB_OPT   = -sv_lib
SIM_DEF_OPT   = +define+
SIM_CACHE_OPT = --cache

# Elaboration check by the synthesis tool, which also refuses reads past an
# array end and subroutines that read module signals
ELAB_CMD     = tools/elab.sh gatesyn lint --rules chip --no-latches --blackbox ICGx1_ASAP7_75t_R

# Equivalence of a surviving mutant from a common reset, and the version line
# that the key of a kept mutant proof includes
EQUIV_RESET_CMD   = tools/equiv_reset.sh
EQUIV_VERSION_CMD = eqcheck --version

# Presence of the tools
TOOLS_USED   = poppy gatesyn eqcheck

# Synthesis at the slow corner, with the timing estimate
SYNTH_CMD    = tools/synth.sh

# Synthesis, then the router under the stock flow scripts, to GDS
PNR_CMD      = tools/pnr.sh

# Equivalence of the netlists: the netlist with its stages, the proof of one
# netlist, the proof of each unit module and that of the top level around them
SYNTH_EQUIV_CMD = tools/synth_equiv.sh
EQUIV_CMD       = tools/equiv_netlist.sh
EQUIV_UNITS_CMD = tools/equiv_units.sh
EQUIV_TOP_CMD   = tools/equiv_top.sh

# Gate-level simulation: the cell models run without their specify blocks
SIM_GLS_ARGS = -nospecify

# Random start state of the design, as a format with the seed
SIM_RANDOM_INIT = --two-state=random:%s --two-state-module ppr_hstap
