# =============================================================================
# flow.mk : commands of the simulator, synthesis, router and checker
# =============================================================================

# simulator
# One thread per run, for compile and simulation alike. By default a run
# spreads over several threads and takes more than twice the CPU time on a
# loaded machine, so a job slot would no longer be one core.
SIM            ?= poppy sim --threads 1 --build-threads 1 --timescale 1ns/1ps
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module cbr_top

# $error, $fatal and failed-assertion lines of a simulation log, the message
# in group 1
SIM_ERROR_LINE  = ^(?:ERROR|FATAL): (.*)

# elaboration checks of the top given as $(1): no latch, loop, undriven or
# multiply driven net
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches -f $(RTL_F)

# synthesis
SYNTH_TOOL = gatesyn

# place and route under the flow scripts
PNR_EXE = laypnr

# equivalence of netlists against the RTL
EQ_TOOL = eqcheck

TOOL_VERSIONS = poppy --version; gatesyn --version; laypnr -version; eqcheck --version
