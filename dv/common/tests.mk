# Common library tests

TESTS += common_fifo
common_fifo_TOP := tb_mg_fifo
common_fifo_FILES := rtl/common/common.f dv/common/tb_mg_fifo_lane.sv dv/common/tb_mg_fifo.sv
common_fifo_SEEDS := 1 2 3
common_fifo_RANDOM_INIT := mg_fifo

TESTS += common_ram
common_ram_TOP := tb_mg_ram
common_ram_FILES := rtl/common/common.f dv/common/tb_mg_ram_sp_lane.sv \
                    dv/common/tb_mg_ram_1r1w_lane.sv dv/common/tb_mg_ram.sv
common_ram_SEEDS := 1 2 3
common_ram_RANDOM_INIT := mg_ram_sp mg_ram_1r1w

TESTS += common_secded
common_secded_TOP := tb_mg_secded
common_secded_FILES := rtl/common/common.f dv/common/tb_mg_secded_lane.sv dv/common/tb_mg_secded.sv
common_secded_SEEDS := 1 2
common_secded_RANDOM_INIT := mg_secded_dec

TESTS += common_tmr
common_tmr_TOP := tb_mg_tmr_reg
common_tmr_FILES := rtl/common/common.f dv/common/mg_tmr_upset.sv dv/common/tb_mg_tmr_reg.sv
common_tmr_SEEDS := 1 2 3
common_tmr_RANDOM_INIT := mg_tmr_reg

TESTS += common_rst_sync
common_rst_sync_TOP := tb_mg_rst_sync
common_rst_sync_FILES := rtl/common/common.f dv/common/tb_mg_rst_sync_lane.sv \
                         dv/common/tb_mg_rst_sync.sv
common_rst_sync_SEEDS := 1 2 3
common_rst_sync_RANDOM_INIT := mg_rst_sync

# The same testbenches in four states, where unknown values show
TESTS += common_fifo_xprop
common_fifo_xprop_TOP := tb_mg_fifo
common_fifo_xprop_FILES := $(common_fifo_FILES)
common_fifo_xprop_SEEDS := 4

TESTS += common_ram_xprop
common_ram_xprop_TOP := tb_mg_ram
common_ram_xprop_FILES := $(common_ram_FILES)
common_ram_xprop_SEEDS := 4

TESTS += common_secded_xprop
common_secded_xprop_TOP := tb_mg_secded
common_secded_xprop_FILES := $(common_secded_FILES)
common_secded_xprop_SEEDS := 3

TESTS += common_tmr_xprop
common_tmr_xprop_TOP := tb_mg_tmr_reg
common_tmr_xprop_FILES := $(common_tmr_FILES)
common_tmr_xprop_SEEDS := 4

TESTS += common_rst_sync_xprop
common_rst_sync_xprop_TOP := tb_mg_rst_sync
common_rst_sync_xprop_FILES := $(common_rst_sync_FILES)
common_rst_sync_xprop_SEEDS := 4

TESTS += common_angle
common_angle_TOP := tb_mg_angle
common_angle_FILES := rtl/common/common.f dv/common/tb_mg_angle.sv
common_angle_SEEDS := 1 2
