# commands of the simulator, synthesis, router and equivalence checker

SIM_RUN        := poppy sim
SIM_RANDOM      = --two-state=random:$(1) --two-state-module $(2)
SIM_LINT       := poppy elab --lint-only
export SIM_LINT

SYNTH          := gatesyn
SYNTH_LINT      = gatesyn lint --top $(1) --rules chip --no-latches -f $(2)

EQUIV          := eqcheck
ROUTER         := laypnr

export SIM_RUN

TOOL_COMMANDS  := poppy gatesyn eqcheck laypnr
SYNTH_RUN       = gatesyn tools/synth.tcl $(1) $(2) $(3) $(4)
SIM_RANDOM_FLAGS := --two-state=random:SEED --two-state-module MODULE
export SIM_RANDOM_FLAGS

include tools/impl.mk
