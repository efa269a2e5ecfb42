# Commands of the house tools, included by the Makefile

SIMULATE    := bash tools/sim.sh
ELABORATE    = gatesyn lint --top dsg_top --rules chip --no-latches -F $(1)
TOOL_VERSIONS = gatesyn --version; poppy --version 2>&1 | head -1; eqcheck --version 2>&1 | head -1; laypnr -version 2>&1 | head -1
