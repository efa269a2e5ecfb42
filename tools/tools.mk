# Commands of the house tools, included by the Makefile

SIMULATE    := bash tools/sim.sh
# The macro models are trusted, so elaboration does not judge their arrays
MACRO_MODELS := $(foreach model,$(wildcard rtl/asap7/*.sv),--ours $(model))
ELABORATE    = gatesyn lint --top dsg_top --rules chip --no-latches $(MACRO_MODELS) -F $(1)
TOOL_VERSIONS = gatesyn --version; poppy --version 2>&1 | head -1; eqcheck --version 2>&1 | head -1; laypnr -version 2>&1 | head -1
SYNTHESIZE   = bash tools/synth.sh $(1)
LAYOUT       = bash tools/layout.sh $(1) $(2)
PROVE_ROUTED = bash tools/eqcheck.sh $(1) $(2)
GATE_SIM     = bash tools/gatesim.sh $(1)
