# Framing loopback through the frame store

TESTS += cs_loop
cs_loop_TOP := tb_mg_cs_loop
cs_loop_FILES := rtl/mg_pkg.sv rtl/common/common.f rtl/buf/buf.f rtl/cs/cs.f dv/cs_unit/tb_mg_cs_loop.sv
cs_loop_PRE := python3 dv/cs_unit/gen_cs_vectors.py --out $(BUILD)/cs_loop --seed 1
cs_loop_ARGS := +vectors=$(BUILD)/cs_loop
cs_loop_SEEDS := 1 2 4
cs_loop_RANDOM_INIT := mg_buf mg_cs_tx mg_cs_rx

# Releases that meet the end of a send, and two releases on one port in one clock
TESTS += cs_loop_collide
cs_loop_collide_TOP := tb_mg_cs_loop
cs_loop_collide_FILES := $(cs_loop_FILES)
cs_loop_collide_PRE := python3 dv/cs_unit/gen_cs_vectors.py --out $(BUILD)/cs_loop_collide --seed 1
cs_loop_collide_ARGS := +vectors=$(BUILD)/cs_loop_collide +collide
cs_loop_collide_SEEDS := 1 2
cs_loop_collide_RANDOM_INIT := $(cs_loop_RANDOM_INIT)

# A PLCW offered again as soon as it is taken, as from a PLCW timer shorter
# than a block on air: frame blocks still go out, one after each control block
TESTS += cs_loop_plcw_flood
cs_loop_plcw_flood_TOP := tb_mg_cs_loop
cs_loop_plcw_flood_FILES := $(cs_loop_FILES)
cs_loop_plcw_flood_PRE := python3 dv/cs_unit/gen_cs_vectors.py --out $(BUILD)/cs_loop_plcw_flood --seed 3
cs_loop_plcw_flood_ARGS := +vectors=$(BUILD)/cs_loop_plcw_flood +plcw_flood
cs_loop_plcw_flood_SEEDS := 1 2
cs_loop_plcw_flood_RANDOM_INIT := $(cs_loop_RANDOM_INIT)

# A committed half-duplex session whose turn is passed again and again, with
# PLCWs offered around the turn word and frames waiting for the next turn
TESTS += cs_loop_turn
cs_loop_turn_TOP := tb_mg_cs_loop
cs_loop_turn_FILES := $(cs_loop_FILES)
cs_loop_turn_PRE := python3 dv/cs_unit/gen_cs_vectors.py --out $(BUILD)/cs_loop_turn --seed 5
cs_loop_turn_ARGS := +vectors=$(BUILD)/cs_loop_turn +turns
cs_loop_turn_SEEDS := 1 2
cs_loop_turn_RANDOM_INIT := $(cs_loop_RANDOM_INIT)

# Flushes aimed at every state of the transmit half, with words and frames
# in flight
TESTS += cs_loop_flush
cs_loop_flush_TOP := tb_mg_cs_loop
cs_loop_flush_FILES := $(cs_loop_FILES)
cs_loop_flush_PRE := python3 dv/cs_unit/gen_cs_vectors.py --out $(BUILD)/cs_loop_flush --seed 6 --frames 60
cs_loop_flush_ARGS := +vectors=$(BUILD)/cs_loop_flush +flushes
cs_loop_flush_SEEDS := 1 2
cs_loop_flush_RANDOM_INIT := $(cs_loop_RANDOM_INIT)
