# Tool bindings: every command of the team's simulator and synthesis lives here.

SIM_TEST = tools/run_sim.sh
ELAB = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)
SYNTH = gatesyn tools/synth.tcl
