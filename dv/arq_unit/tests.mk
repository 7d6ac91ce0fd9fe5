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
mac_unit_FILES := rtl/mg_pkg.sv rtl/common/common.f rtl/mac/mac.f dv/arq_unit/tb_mg_mac_unit.sv
mac_unit_RANDOM_INIT := mg_mac mg_mac_words

# A full window held on a lost resend, ended by the sender timeout
TESTS += arq_hold
arq_hold_TOP := tb_mg_arq_hold
arq_hold_FILES := rtl/mg_pkg.sv rtl/common/common.f rtl/arq/arq.f dv/arq_unit/tb_mg_arq_hold.sv
arq_hold_RANDOM_INIT := mg_arq_tx mg_arq_rx mg_arq_xfer
