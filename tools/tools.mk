# Commands of the team's simulator, synthesis, layout and equivalence tools.
# Everything outside tools/ reaches them through these variables.

# SIMULATION
SIM := poppy sim
# Seed option, with SEED left as a word for scripts to fill in.
SIM_SEED := --seed SEED
SIM_RANDOM_INIT = --two-state=random:$(1) --two-state-module $(2)
# The same with SEED and MODULE left as words for scripts to fill in.
SIM_RANDOM_TEMPLATE := --two-state=random:SEED --two-state-module MODULE
SIM_PLUSARG = +$(1)

# ELABORATION CHECK
# Refuses latches, combinational loops, undriven and multiply driven nets.
ELAB_CHECK = gatesyn lint --top $(1) --rules chip --no-latches

# SYNTHESIS, LAYOUT, EQUIVALENCE
SYNTH := gatesyn
LAYOUT := laypnr
EQUIV := eqcheck
LAYOUT_EXE := $(shell command -v laypnr 2>/dev/null)
