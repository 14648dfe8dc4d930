# Team tool commands of the layout flow, which runs outside CI. The Makefile's layout block
# calls these, so it names none of the tools.

# SYNTHESIS FOR LAYOUT
# $(1) top, $(2) libraries (macros last), $(3) SDC, $(4) threads, $(5) netlist, $(6) file
# list, $(7) top parameters as NAME=VALUE, $(8) folder of the stages that guide the
# equivalence check
PNR_SYNTH_CMD = $(SYNTH_BIN) --top $(1) $(foreach lib,$(2),--lib $(lib)) --sdc $(3) --same-polarity \
  --threads $(4) $(foreach param,$(7),-G $(param)) --stages $(8) --stat $(5).stat -o $(5) -f $(6)

# PLACE AND ROUTE
# The stock OpenROAD flow with the router in place of openroad and the netlist above in place
# of its own synthesis. $(1) config.mk, $(2) work folder, $(3) netlist, $(4) threads. The
# caller's make variables are not passed on.
PNR_FLOW_CMD = command -v laypnr > /dev/null && env MAKEFLAGS= MAKELEVEL= make -f $(FLOW_HOME)/Makefile \
  DESIGN_CONFIG=$(abspath $(1)) WORK_HOME=$(abspath $(2)) FLOW_HOME=$(FLOW_HOME) \
  OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(4) SYNTH_NETLIST_FILES=$(abspath $(3)) finish

# EQUIVALENCE
# The routed netlist against a reference of the RTL at the same top parameters. $(1) top,
# $(2) libraries, $(3) file list, $(4) top parameters, $(5) stages folder, $(6) routed
# netlist, $(7) work folder, $(8) wall budget in seconds, $(9) threads
PNR_EQ_CMD = tools/pnr_eq.sh '$(1)' '$(2)' '$(3)' '$(4)' '$(5)' '$(6)' '$(7)' '$(8)' '$(9)'

# GATE-LEVEL SIMULATION
# The synthesized netlist runs from unknown values with the kit's cell models, timing checks
# off. {files}, {top}, {seed} and {args} are filled in by scripts/run_tests.py.
# $(1) netlist, $(2) top parameters as NAME=VALUE, given to the testbench top and, as
# NETLIST_<NAME> macros, to the netlist's shell. GATE_NETLIST is defined for testbench code
# that reaches into the RTL by name.
PNR_CELL_MODELS = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
PNR_GATE_FILES = $(1) $(PNR_CELL_MODELS) -DGATE_NETLIST $(foreach param,$(2),-G$(param) -DNETLIST_$(param))
PNR_GATE_SIM_CMD = poppy sim {files} --top {top} --seed {seed} -nospecify --timescale 1ns/1ps {args}
