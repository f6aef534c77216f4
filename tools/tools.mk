# Tool commands of the team's flow (simulator, synthesis, layout, equivalence)

# Simulator: placeholders are filled in by dv/run_tests.py
SIM_CMD  ?= poppy sim -f {files} --top {top} {defines} {plusargs} --seed {seed}

# Extra simulator options for a run from a random two-state initial state of the design
SIM_RANDOM_INIT ?= --two-state=random:{seed} --two-state-module cur_sls_infer

# Elaboration check on the RTL
ELAB_CMD ?= gatesyn lint --rules chip --no-latches

# Synthesis, layout and equivalence
SYNTH    ?= gatesyn
PNR_EXE  ?= laypnr
EQCHECK  ?= eqcheck
