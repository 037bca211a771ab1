# Commands of the simulator, synthesis, equivalence and layout tools

# Programs on PATH
TOOL_PROGRAMS := poppy gatesyn

# Simulation
# The runner fills the placeholders. A define, parameter or random start
# state is written with the matching format, where {} is its value.
# A run ends at its 20th error, because an assertion that fails every cycle
# otherwise writes a log of several hundred megabytes.
SIM_THREADS ?= 1
SIM_CMD = poppy sim -f {files} --top {top} --seed {seed} --threads $(SIM_THREADS) --stop-after-errors 20 {defines} {params} {random_init} {plusargs}
SIM_BUILD_CMD = poppy sim --lint-only -f {files} --top {top} {defines} {params}
SIM_DEFINE_FORMAT = -D{}
SIM_PARAM_FORMAT = -G{}
SIM_RANDOM_INIT_FORMAT = --two-state=random:{seed} --two-state-module {}
SIM_ERROR_PATTERN = ^(ERROR|FATAL)\b|: error:|^poppy: error

# Elaboration check
# $(1) top, $(2) defines, $(3) file list, $(4) macro stubs, $(5) run record.
# Without --rules chip and --no-latches the check passes latches, loops and
# undriven or multiply driven nets, so neither may be dropped.
ELAB_CMD = rm -f $(5) && gatesyn --run-record $(5) lint --top $(1) --rules chip --no-latches --portable --ours $(4) --empty-blackboxes $(addprefix -D,$(2)) -f $(3)
