# Formal properties, also run as concurrent assertions in simulation

TESTS += formal_buf_props
formal_buf_props_TOP := tb_mg_buf_props
formal_buf_props_FILES := dv/formal/small.f rtl/mg_pkg.sv rtl/common/common.f rtl/buf/buf.f \
                          formal/mg_buf_props.sv formal/mg_buf_bind.sv dv/formal/tb_mg_buf_props.sv
formal_buf_props_SEEDS := 1 2
formal_buf_props_RANDOM_INIT := mg_buf

# The go-back-n properties, bound into the unit under its own testbenches
FORMAL_ARQ_FILES := formal/mg_arq_props.sv formal/mg_arq_bind.sv

TESTS += formal_arq_props
formal_arq_props_TOP := tb_mg_arq_unit
formal_arq_props_FILES := rtl/mg_pkg.sv rtl/common/common.f rtl/arq/arq.f dv/arq_unit/tb_arq_pkg.sv \
                          dv/arq_unit/tb_arq_end.sv dv/arq_unit/tb_mg_arq_unit.sv $(FORMAL_ARQ_FILES)
formal_arq_props_SEEDS := 1 2
formal_arq_props_RANDOM_INIT := mg_arq_tx mg_arq_rx mg_arq_xfer

TESTS += formal_arq_hold_props
formal_arq_hold_props_TOP := tb_mg_arq_hold
formal_arq_hold_props_FILES := rtl/mg_pkg.sv rtl/common/common.f rtl/arq/arq.f \
                               dv/arq_unit/tb_mg_arq_hold.sv $(FORMAL_ARQ_FILES)
formal_arq_hold_props_RANDOM_INIT := mg_arq_tx mg_arq_rx mg_arq_xfer

TESTS += formal_arq_progress
formal_arq_progress_TOP := tb_mg_arq_progress
formal_arq_progress_FILES := dv/formal/small.f rtl/mg_pkg.sv rtl/common/common.f rtl/arq/arq.f \
                             $(FORMAL_ARQ_FILES) dv/formal/tb_mg_arq_progress.sv
formal_arq_progress_SEEDS := 1 2
