# Mutant M12 in mg_acq

# Read the design from gold/ and the mutated copy from the current folder.
# The submodules are unchanged, so both sides take them as black boxes.
[gold]
read_slang -DSYNTHESIS -I gold/rtl/common --top mg_acq \
  --blackboxed-module mg_acq_power --blackboxed-module mg_acq_band_edge \
  --blackboxed-module mg_acq_fll --blackboxed-module mg_acq_step \
  gold/rtl/mg_pkg.sv gold/rtl/common/mg_mult.sv gold/rtl/common/mg_split_acc.sv \
  gold/rtl/acq/mg_acq_tables_pkg.sv gold/rtl/acq/mg_acq_power.sv \
  gold/rtl/acq/mg_acq_band_edge.sv gold/rtl/acq/mg_acq_fll.sv gold/rtl/acq/mg_acq_step.sv \
  gold/rtl/acq/mg_acq.sv
prep -top mg_acq

[gate]
read_slang -DSYNTHESIS -I rtl/common --top mg_acq \
  --blackboxed-module mg_acq_power --blackboxed-module mg_acq_band_edge \
  --blackboxed-module mg_acq_fll --blackboxed-module mg_acq_step \
  rtl/mg_pkg.sv rtl/common/mg_mult.sv rtl/common/mg_split_acc.sv \
  rtl/acq/mg_acq_tables_pkg.sv rtl/acq/mg_acq_power.sv \
  rtl/acq/mg_acq_band_edge.sv rtl/acq/mg_acq_fll.sv rtl/acq/mg_acq_step.sv \
  rtl/acq/mg_acq.sv
prep -top mg_acq

[strategy sat]
use sat
depth 5
