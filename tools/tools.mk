# commands of the simulator, synthesis, router and equivalence checker

# one thread a run, because make runs many side by side and extra threads only add cpu time.
# runs of one bench share a compile cache (DIR is the bench's own folder)
SIM_RUN        := poppy sim --threads 1
SIM_CACHE_FLAGS := --cache DIR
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
export SIM_RANDOM_FLAGS SIM_CACHE_FLAGS

include tools/impl.mk
