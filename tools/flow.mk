# Tool commands for the Makefile; every vendor tool name and option lives here

SIMULATOR       ?= poppy
SIM_RUN         ?= $(SIMULATOR) sim --timescale 1ns/1ps
SIM_RANDOM_START ?= --two-state=random:{seed} --two-state-module ikr_top
# Test and regression runs: one thread a run, and each build compiled once into {dir}
SIM_CACHE_OPTS  ?= --threads 1 --cache {dir}
ELAB_CHECK      ?= gatesyn lint --rules chip --no-latches --blackbox ikr_clock_gate
SYNTHESIS       ?= gatesyn
EQUIVALENCE     ?= eqcheck
ROUTER          ?= laypnr

# Tools each target needs; a missing one fails the target
TOOLS_test  := $(SIMULATOR)
TOOLS_regress := $(SIMULATOR)
TOOLS_elab  := gatesyn
TOOLS_synth := gatesyn $(ROUTER)
TOOLS_pnr   := gatesyn $(ROUTER) $(EQUIVALENCE)
