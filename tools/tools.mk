SYNTH_TOOL ?= gatesyn
SIM_TOOL ?= poppy
EQUIV_TOOL ?= eqcheck

# design rule check of the elaborated design
# The clock gate and the macros stay black boxes. Their models are read as
# trusted sources only so that their ports are declared.
ELAB = $(SYNTH_TOOL) lint --top $(TOP) --rules chip --no-latches \
	--blackbox bc_clock_gate $(addprefix --blackbox ,$(MACRO_CELLS)) \
	$(addprefix --ours ,$(MACRO_MODELS)) -f $(RTL_F)

# synthesis, with its settings in SYNTH_* variables of the environment
SYNTH = $(SYNTH_TOOL) tools/synth.tcl

# simulation: four-state runs, and Verilator builds of C++ harnesses
SIM_RUN = $(SIM_TOOL) sim
# A netlist runs without the cells' timing paths and checks, from unknown
# register and memory contents.
SIM_GATE_RUN = $(SIM_TOOL) sim -nospecify
SIM_VERILATE = $(SIM_TOOL) verilate

# top-level harness build, with the simulator's build report in its log
# A report of the mixed form means that the harness runs many times slower.
SIM_VERILATE_REPORTED = env POPPY_LOG=1 $(SIM_TOOL) verilate
SIM_FORM := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))sim_form.sh

# equivalence of a netlist and its reference, given a job file
EQUIV_RUN = $(EQUIV_TOOL) --config
# equivalence of a netlist and the RTL at given parameters
EQUIV_NETLIST := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))equiv_netlist.sh

# The unit equivalence hook of the mutant table is a shell script, so it
# takes the program names from the environment.
export SYNTH_TOOL EQUIV_TOOL

# layout: the stock flow runs the router in place of OpenROAD
LAYOUT_TOOL ?= laypnr
LAYOUT_EXE = $(shell command -v $(LAYOUT_TOOL))
