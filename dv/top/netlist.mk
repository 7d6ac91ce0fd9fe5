# The synthesized large-build netlist of the whole modem, started from X with
# the ASAP7 cell models and the macro models, must leave reset with every
# control output known in every clock: make netlist-xstart. The first step
# synthesizes the top.
LONG_TESTS += top_large_netlist_xstart
top_large_netlist_xstart_TOP := tb_mg_modem_xstart
top_large_netlist_xstart_PRE = $(MAKE) --no-print-directory synth-run-large.mg_modem
top_large_netlist_xstart_FILES = $(BUILD)/synth/large/mg_modem/mg_modem.v $(ASAP7_CELL_MODELS) \
  $(wildcard rtl/common/macro_models/*.sv) dv/top/tb_mg_modem_xstart.sv
top_large_netlist_xstart_ARGS := -nospecify +clocks=10000

# The same check on a copy of that netlist whose DMA read flip-flops have no
# reset. It must fail and name the read handshake outputs, or the check is
# blind. netlist-xstart runs it after the test above, on the same netlist.
top_large_netlist_xstart_planted_TOP := tb_mg_modem_xstart
top_large_netlist_xstart_planted_PRE = python3 dv/top/unreset_netlist.py \
  $(BUILD)/synth/large/mg_modem/mg_modem.v $(BUILD)/top_large_netlist_xstart_planted/mg_modem.v \
  --prefix u_host.u_dma_rd.
top_large_netlist_xstart_planted_FILES = $(BUILD)/top_large_netlist_xstart_planted/mg_modem.v \
  $(ASAP7_CELL_MODELS) $(wildcard rtl/common/macro_models/*.sv) dv/top/tb_mg_modem_xstart.sv
top_large_netlist_xstart_planted_ARGS := -nospecify +clocks=2000

.PHONY: netlist-xstart
netlist-xstart:
	@started=$$SECONDS; \
	TEST_TIMEOUT=7200 $(MAKE) --no-print-directory test JOBS=1 T=top_large_netlist_xstart; \
	echo "netlist-xstart: synthesis and simulation took $$((SECONDS - started)) s"
	@$(MAKE) --no-print-directory test-run-top_large_netlist_xstart_planted || true
	@log=$(BUILD)/top_large_netlist_xstart_planted/seed_1.log; \
	if [ "$$(cat $(BUILD)/top_large_netlist_xstart_planted/status 2>/dev/null)" = FAIL ] \
	  && grep -q 'm_axi_arvalid_o unknown' $$log && grep -q 'm_axi_rready_o unknown' $$log; then \
	  echo "netlist-xstart: the planted copy failed as it must"; \
	else \
	  echo "FAIL netlist-xstart: the planted copy was not caught, see $$log"; exit 1; \
	fi
