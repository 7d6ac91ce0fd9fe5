# Link layer: frame store, framing and go-back-n

LINK_BUF_FILES := rtl/mg_pkg.sv rtl/common/common.f rtl/buf/buf.f dv/link/mg_macro_backdoor.sv \
                  dv/link/mg_buf_model.sv

TESTS += link_buf
link_buf_TOP := tb_mg_buf
link_buf_FILES := $(LINK_BUF_FILES) dv/link/tb_mg_buf.sv
link_buf_SEEDS := 1 2
link_buf_RANDOM_INIT := mg_buf

TESTS += link_buf_small
link_buf_small_TOP := tb_mg_buf
link_buf_small_FILES := dv/link/small.f $(LINK_BUF_FILES) dv/link/tb_mg_buf.sv
link_buf_small_SEEDS := 3
link_buf_small_RANDOM_INIT := mg_buf

LINK_CS_FILES := rtl/mg_pkg.sv rtl/common/common.f rtl/buf/buf.f rtl/cs/cs.f dv/link/mg_buf_model.sv \
                 dv/link/mg_macro_backdoor.sv dv/link/mg_link_model.sv

TESTS += link_cs
link_cs_TOP := tb_mg_cs
link_cs_FILES := $(LINK_CS_FILES) dv/link/tb_mg_cs.sv
link_cs_PRE := python3 dv/link/gen_crc_vectors.py --out $(BUILD)/link_cs --seed 11
link_cs_ARGS := +vectors=$(BUILD)/link_cs
link_cs_SEEDS := 1 2
link_cs_RANDOM_INIT := mg_buf mg_cs mg_cs_tx mg_cs_rx

TESTS += link_model
link_model_TOP := tb_link_model
link_model_FILES := rtl/mg_pkg.sv dv/link/mg_link_model.sv dv/link/tb_link_model.sv
link_model_PRE := python3 dv/link/gen_crc_vectors.py --out $(BUILD)/link_model --seed 5
link_model_ARGS := +vectors=$(BUILD)/link_model

# Longer random runs, by name outside CI
LONG_TESTS += link_buf_long
link_buf_long_TOP := tb_mg_buf
link_buf_long_FILES := $(link_buf_FILES)
link_buf_long_ARGS := +scale=10
link_buf_long_SEEDS := 11 12 13 14
link_buf_long_RANDOM_INIT := mg_buf

LONG_TESTS += link_cs_long
link_cs_long_TOP := tb_mg_cs
link_cs_long_FILES := $(link_cs_FILES)
link_cs_long_PRE := python3 dv/link/gen_crc_vectors.py --out $(BUILD)/link_cs_long --seed 12
link_cs_long_ARGS := +vectors=$(BUILD)/link_cs_long +scale=8
link_cs_long_SEEDS := 11 12 13 14
link_cs_long_RANDOM_INIT := mg_buf mg_cs mg_cs_tx mg_cs_rx

LINK_ARQ_FILES := rtl/mg_pkg.sv rtl/common/common.f rtl/arq/arq.f dv/link/mg_buf_model.sv \
                  dv/link/mg_link_model.sv dv/common/mg_tmr_upset.sv dv/link/tb_mg_arq_side.sv

TESTS += link_arq
link_arq_TOP := tb_mg_arq
link_arq_FILES := $(LINK_ARQ_FILES) dv/link/tb_mg_arq.sv
link_arq_SEEDS := 1 2
link_arq_RANDOM_INIT := mg_arq

# A seed on which the window fills while a resume point lost again is held
TESTS += link_arq_hold
link_arq_hold_TOP := tb_mg_arq
link_arq_hold_FILES := $(link_arq_FILES)
link_arq_hold_SEEDS := 5
link_arq_hold_RANDOM_INIT := mg_arq

# Single upsets in one copy of the voted tables and state of both units, under
# the traffic of link_arq
TESTS += link_arq_upset
link_arq_upset_TOP := tb_mg_arq
link_arq_upset_FILES := $(link_arq_FILES)
link_arq_upset_ARGS := +upsets=300
link_arq_upset_SEEDS := 3
link_arq_upset_RANDOM_INIT := mg_arq

# The same upsets in the synthesized netlist of the unit (large build) with
# the ASAP7 cell models, started from X, by name outside CI. The first step
# synthesizes the unit, and the short run stops after the first phases and a
# reset in mid-traffic.
ASAP7_CELL_MODELS = $(sort $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))

LONG_TESTS += link_arq_netlist
link_arq_netlist_TOP := tb_mg_arq
link_arq_netlist_PRE = $(MAKE) --no-print-directory synth-run-large.mg_arq \
  && python3 dv/link/gen_netlist_upsets.py --registers $(BUILD)/synth/large/mg_arq/registers.tsv \
     --instance u_arq --out $(BUILD)/link_arq_netlist/tb_arq_netlist_upsets.svh --count 400 --seed 9
link_arq_netlist_FILES = rtl/mg_pkg.sv dv/link/mg_buf_model.sv dv/link/mg_link_model.sv \
  +define+MG_ARQ_NETLIST +incdir+$(BUILD)/link_arq_netlist $(BUILD)/synth/large/mg_arq/mg_arq.v \
  $(ASAP7_CELL_MODELS) dv/link/tb_mg_arq_side.sv dv/link/tb_mg_arq.sv
link_arq_netlist_ARGS := +short +upsets=100
link_arq_netlist_SEEDS := 1

LONG_TESTS += link_arq_long
link_arq_long_TOP := tb_mg_arq
link_arq_long_FILES := $(link_arq_FILES)
link_arq_long_ARGS := +scale=4
link_arq_long_SEEDS := 11 12 13
link_arq_long_RANDOM_INIT := mg_arq

# The PLCW timer in force is the larger of the register and the floor that
# the session unit derives from the transmit parameters
TESTS += link_arq_plcw_period
link_arq_plcw_period_TOP := tb_mg_arq
link_arq_plcw_period_FILES := $(link_arq_FILES)
link_arq_plcw_period_ARGS := +plcw_period
link_arq_plcw_period_RANDOM_INIT := mg_arq
