# Go-back-n unit and session unit tests

ARQ_UNIT_FILES := rtl/mg_pkg.sv rtl/common/common.f rtl/arq/arq.f dv/arq_unit/tb_arq_pkg.sv \
                  dv/arq_unit/tb_arq_end.sv dv/arq_unit/tb_mg_arq_unit.sv

TESTS += arq_unit
arq_unit_TOP := tb_mg_arq_unit
arq_unit_FILES := $(ARQ_UNIT_FILES)
arq_unit_SEEDS := 1 2
arq_unit_RANDOM_INIT := mg_arq_tx mg_arq_rx mg_arq_xfer

TESTS += mac_unit
mac_unit_TOP := tb_mg_mac_unit
mac_unit_FILES := rtl/mg_pkg.sv rtl/common/common.f rtl/mac/mac.f dv/common/mg_tmr_upset.sv \
                  dv/arq_unit/tb_mg_mac_unit.sv
mac_unit_RANDOM_INIT := mg_mac mg_mac_words mg_mac_ladder mg_mac_turn mg_mac_rate

# Single upsets in one copy of the voted session state of either side
TESTS += mac_unit_upset
mac_unit_upset_TOP := tb_mg_mac_unit
mac_unit_upset_FILES := $(mac_unit_FILES)
mac_unit_upset_ARGS := +upsets=200
mac_unit_upset_SEEDS := 2
mac_unit_upset_RANDOM_INIT := mg_mac mg_mac_words mg_mac_ladder mg_mac_turn mg_mac_rate

# The same upsets in the synthesized netlists (large build) with the ASAP7
# cell models, started from X, by name outside CI. The first step synthesizes
# the unit.
LONG_TESTS += mac_unit_netlist
mac_unit_netlist_TOP := tb_mg_mac_unit
mac_unit_netlist_PRE = $(MAKE) --no-print-directory synth-run-large.mg_mac \
  && python3 dv/link/gen_netlist_upsets.py --registers $(BUILD)/synth/large/mg_mac/registers.tsv \
     --instance 'g_side[0].dut' --instance 'g_side[1].dut' --clock clk \
     --out $(BUILD)/mac_unit_netlist/tb_mac_netlist_upsets.svh --count 200 --seed 9
mac_unit_netlist_FILES = rtl/mg_pkg.sv rtl/mac/mg_mac_pkg.sv +define+MG_MAC_NETLIST \
  +incdir+$(BUILD)/mac_unit_netlist $(BUILD)/synth/large/mg_mac/mg_mac.v $(ASAP7_CELL_MODELS) \
  dv/arq_unit/tb_mg_mac_unit.sv
mac_unit_netlist_ARGS := +upsets=200

# A full window held on a lost resend, ended by the sender timeout
TESTS += arq_hold
arq_hold_TOP := tb_mg_arq_hold
arq_hold_FILES := rtl/mg_pkg.sv rtl/common/common.f rtl/arq/arq.f dv/arq_unit/tb_mg_arq_hold.sv
arq_hold_RANDOM_INIT := mg_arq_tx mg_arq_rx mg_arq_xfer
