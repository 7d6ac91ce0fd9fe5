# Synthesis and simulator commands

# Simulator run of one test, every seed
SIM_TEST := tools/run_test.sh

# Read the design as synthesis does. It fails on a latch, a combinational
# loop, or an undriven or multiply driven net, with the macros as black boxes.
ELAB_FLAGS := --rules chip --no-latches $(addprefix --blackbox ,$(MACROS))
elab_design = gatesyn lint --top $(2) $(ELAB_FLAGS) -f $(1)

# Synthesize a voted register and count its flip-flops
tmr_check = gatesyn tools/tmr_check.tcl $(1) $(2) "$(strip $(3))" "$(strip $(4))"
