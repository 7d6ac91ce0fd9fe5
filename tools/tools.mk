# Synthesis and simulator commands

# Simulator run of one test, every seed
SIM_TEST := tools/run_test.sh

# Simulator options of a netlist run. The cell models' timing is left out,
# because the netlists run with an ideal clock and no delays.
NETLIST_SIM_ARGS := -nospecify

# Read the design as synthesis does. It fails on a latch, a combinational
# loop, or an undriven or multiply driven net, with the macros as black boxes.
ELAB_FLAGS := --rules chip --no-latches $(addprefix --blackbox ,$(MACROS))
elab_design = gatesyn lint --top $(2) $(ELAB_FLAGS) -f $(1)

# Synthesize a design with the defines of its build and check that each voted
# bit keeps three flip-flops, that each named register is voted and, where
# asked, that no flip-flop is left outside the voted copies
tmr_check = gatesyn tools/tmr_check.tcl $(1) $(2) $(3) "$(strip $(4))" "$(strip $(5))" "$(strip $(6))" $(if $(7),1,0) "$(strip $(8))" "$(strip $(9))"

# Synthesize a top at the slow corner with the memory macros, and report its
# timing and area, then the release of its reset at both corners in the
# router's timer. Arguments 10 to 12 are the fast-corner cells, the LEF views
# and the wire values of the platform.
synth_top = tools/synth.sh $(2) -top $(1) -sdc $(3) -libs "$(strip $(4))" \
  -macros "$(strip $(5))" -dont_use "$(strip $(6))" -defines "$(strip $(7))" \
  -sources "$(strip $(8))" -threads $(9) -fast_libs "$(strip $(10))" -lefs "$(strip $(11))" -rc $(12)

# Place and route one synthesized top under the stock flow, with the router
# standing in for OpenROAD. Arguments: work folder, top, netlist, cores.
PNR_EXE := $(shell command -v laypnr)
pnr_flow = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(1)) PNR_TOP=$(2) PNR_NETLIST=$(abspath $(3)) NUM_CORES=$(4) \
  OPENROAD_EXE=$(PNR_EXE) finish

# Run a script of OpenROAD commands on a finished layout, with the router
# standing in for OpenROAD. Arguments: work folder, top, netlist, script.
pnr_script = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(1)) PNR_TOP=$(2) PNR_NETLIST=$(abspath $(3)) \
  OPENROAD_EXE=$(PNR_EXE) RUN_SCRIPT=$(abspath $(4)) run

# Prove a routed netlist equal to the RTL of its top, guided by the stages of
# its synthesis. Arguments: folder, top, netlist, stages, cell libraries,
# macros, defines, sources, wall-clock budget in seconds.
equiv_check = tools/equiv.sh $(1) -top $(2) -netlist $(3) -stages $(4) -libs "$(strip $(5))" \
  -macros "$(strip $(6))" -defines "$(strip $(7))" -sources "$(strip $(8))" -wall $(9)

# Line and branch coverage under Verilator: one test in its build or run
# phase, a shipped build listed with no stimulus, and the report with the
# annotated sources
coverage_test = tools/coverage.sh $(1) $(2)
coverage_design = tools/coverage.sh design $(1) $(2) "$(3)" $(4)
coverage_report = tools/coverage.sh report $(1) $(2) $(3) $(4) "$(5)" "$(6)" $(7) $(8) "$(9)"
