# Commands of the team's tools, included by the Makefile

# Simulator: compile and run one test. One thread a run, because the checks
# run many simulations side by side, and more threads a run then spend more
# CPU time for the same result (about twice the time under make ci's load).
SIM_RUN = poppy sim --threads 1 --build-threads 1
SIM_SEED = --seed
# Random initial state of the named module; SEED and MODULE are filled in per test
SIM_RANDOM_STATE = --two-state=random:SEED --two-state-module MODULE

# Synthesis lint: refuse latches, loops, undriven and multiply driven nets
ELAB_RUN = gatesyn lint --rules chip --no-latches

TOOLS_REQUIRED = poppy gatesyn

# A simulator log line that marks a compile error, as opposed to a failed test
SIM_BUILD_ERROR = ^[^ ]+:[0-9]+: error:
