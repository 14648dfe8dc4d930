# Team tool commands. Every call of the simulator, synthesis, the router or the equivalence
# checker is defined here, so the rest of the build names none of them.

# SIMULATION
# A run compiles and executes at once. {files}, {top}, {seed}, {dut} and {args} are filled in
# by scripts/run_tests.py; the design under test starts from a random two-state value.
SIM_CMD := poppy sim {files} --top {top} --seed {seed} --two-state=random:{seed} --two-state-module {dut} {args}
SIM_X_CMD := poppy sim {files} --top {top} --seed {seed} {args}
SIM_PARAM := -G{name}={value}

# ELABORATION CHECK
# Refuses latches, combinational loops and undriven or multiply driven nets.
ELAB_CMD = gatesyn lint --top $(1) --rules chip --no-latches --ours $(2) -f $(3)

# SYNTHESIS
SYNTH_BIN := gatesyn
SYNTH_CMD = $(SYNTH_BIN) --top $(1) $(foreach lib,$(2),--lib $(lib)) --sdc $(3) --same-polarity --threads $(4) -o $(5) -f $(6)
