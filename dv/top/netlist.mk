# Synthesized netlists in simulation

# Build whose full netlist the tests take, large unless NETLIST_BUILD=small.
# A test synthesizes the top first unless its netlist is newer than every
# source and synthesis setting.
NETLIST_BUILD ?= large
NETLIST := $(BUILD)/synth/$(NETLIST_BUILD)/mg_modem/mg_modem.v
NETLIST_INPUTS := rtl syn/mg_modem.sdc tools/synth.tcl tools/synth.sh
netlist_synth = { [ -f $(NETLIST) ] && [ -z "$$(find $(NETLIST_INPUTS) -type f -newer $(NETLIST) | head -n 1)" ] \
  && echo "netlist: $(NETLIST) is newer than its sources"; } \
  || $(MAKE) --no-print-directory synth-run-$(NETLIST_BUILD).mg_modem
NETLIST_MODELS = $(ASAP7_CELL_MODELS) $(wildcard rtl/common/macro_models/*.sv)

# The netlist started from X with the ASAP7 cell models and the macro models
# must leave reset with every control output known in every clock: make
# netlist-xstart.
NETLIST_XSTART := top_$(NETLIST_BUILD)_netlist_xstart
LONG_TESTS += $(NETLIST_XSTART)
$(NETLIST_XSTART)_TOP := tb_mg_modem_xstart
$(NETLIST_XSTART)_PRE = $(netlist_synth)
$(NETLIST_XSTART)_FILES = $(NETLIST) $(NETLIST_MODELS) dv/top/tb_mg_modem_xstart.sv
NETLIST_SAMPLE_CLOCKS_large := 4
NETLIST_SAMPLE_CLOCKS_small := 15
$(NETLIST_XSTART)_ARGS := $(NETLIST_SIM_ARGS) +clocks=10000 +sample_clocks=$(NETLIST_SAMPLE_CLOCKS_$(NETLIST_BUILD))

# The same check on a copy of that netlist whose DMA read flip-flops have no
# reset. It must fail and name the read handshake outputs, or the check is
# blind. netlist-xstart runs it after the test above, on the same netlist.
LONG_TESTS += $(NETLIST_XSTART)_planted
$(NETLIST_XSTART)_planted_TOP := tb_mg_modem_xstart
$(NETLIST_XSTART)_planted_PRE = python3 dv/top/unreset_netlist.py \
  $(NETLIST) $(BUILD)/$(NETLIST_XSTART)_planted/mg_modem.v --prefix u_host.u_dma_rd.
$(NETLIST_XSTART)_planted_FILES = $(BUILD)/$(NETLIST_XSTART)_planted/mg_modem.v \
  $(NETLIST_MODELS) dv/top/tb_mg_modem_xstart.sv
$(NETLIST_XSTART)_planted_ARGS := $(NETLIST_SIM_ARGS) +clocks=2000 +sample_clocks=$(NETLIST_SAMPLE_CLOCKS_$(NETLIST_BUILD))

.PHONY: netlist-xstart
netlist-xstart:
	@started=$$SECONDS; \
	TEST_TIMEOUT=7200 $(MAKE) --no-print-directory test JOBS=1 T=$(NETLIST_XSTART); \
	echo "netlist-xstart: synthesis and simulation took $$((SECONDS - started)) s"
	@$(MAKE) --no-print-directory test-run-$(NETLIST_XSTART)_planted || true
	@log=$(BUILD)/$(NETLIST_XSTART)_planted/seed_1.log; \
	if [ "$$(cat $(BUILD)/$(NETLIST_XSTART)_planted/status 2>/dev/null)" = FAIL ] \
	  && grep -q 'm_axi_arvalid_o unknown' $$log && grep -q 'm_axi_rready_o unknown' $$log; then \
	  echo "netlist-xstart: the planted copy failed as it must"; \
	else \
	  echo "FAIL netlist-xstart: the planted copy was not caught, see $$log"; exit 1; \
	fi

# Two modems with the netlist as modem A and the RTL as modem B, from X:
# make netlist-top. The test is the short form of the duplex end-to-end test,
# uncoded only, with three SEQ frames and one EXP frame each way under the
# scoreboard and the link check. Modem A's netlist is a copy whose top is
# renamed, and a generate branch in tb_mg_top_netlist.sv places it. The test
# groups that read signals inside modem A are left out of this build.
NETLIST_TOP := top_$(NETLIST_BUILD)_netlist_e2e
NETLIST_TOP_COPY = $(BUILD)/$(NETLIST_TOP)/mg_modem_gate.v
NETLIST_TOP_ARGS_large := +esn0_tenths=150 $(TOP_CHANNEL) $(TOP_LARGE_HAIL) +window=64 +max_len=300
NETLIST_TOP_ARGS_small := +stall_limit=6000000 $(TOP_CHANNEL) $(TOP_SMALL_HAIL) +window=8 +max_len=120
LONG_TESTS += $(NETLIST_TOP)
$(NETLIST_TOP)_TOP := tb_mg_top
$(NETLIST_TOP)_PRE = $(netlist_synth) \
  && python3 dv/top/rename_netlist.py $(NETLIST) $(NETLIST_TOP_COPY) --top mg_modem --name mg_modem_gate
$(NETLIST_TOP)_FILES = $(NETLIST_TOP_COPY) $(ASAP7_CELL_MODELS) \
  $(FLIST_$(NETLIST_BUILD)) dv/top/tb_mg_top_netlist.sv $(TOP_TB)
$(NETLIST_TOP)_ARGS := $(NETLIST_SIM_ARGS) +test=e2e_duplex $(NETLIST_TOP_ARGS_$(NETLIST_BUILD)) \
  +progress=100000 +div=1 +rates=1 +frames=3 +exp_frames=1 +drops=0 +fill=0
$(NETLIST_TOP)_TIMEOUT := 36000

# The same test with the RTL, renamed, in place of the netlist. It checks the
# testbench's netlist path in minutes and with the memory of an RTL run.
LONG_TESTS += $(NETLIST_TOP)_rtl
$(NETLIST_TOP)_rtl_TOP := tb_mg_top
$(NETLIST_TOP)_rtl_PRE = python3 dv/top/rename_netlist.py rtl/mg_modem.sv \
  $(BUILD)/$(NETLIST_TOP)_rtl/mg_modem_gate.sv --top mg_modem --name mg_modem_gate
$(NETLIST_TOP)_rtl_FILES = $(BUILD)/$(NETLIST_TOP)_rtl/mg_modem_gate.sv $(FLIST_$(NETLIST_BUILD)) \
  dv/top/tb_mg_top_netlist.sv $(TOP_TB)
$(NETLIST_TOP)_rtl_ARGS := $(filter-out $(NETLIST_SIM_ARGS),$($(NETLIST_TOP)_ARGS))

.PHONY: netlist-top
netlist-top:
	@started=$$SECONDS; \
	$(MAKE) --no-print-directory test JOBS=1 T=$(NETLIST_TOP); \
	echo "netlist-top: synthesis and simulation took $$((SECONDS - started)) s"
