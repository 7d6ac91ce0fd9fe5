# Mutant M17 in mg_dfe

# Read the design from gold/ and the mutated copy from the current folder.
# The submodules are unchanged, so both sides take them as black boxes.
[gold]
read_slang -DSYNTHESIS -I gold/rtl/common --top mg_dfe \
  --blackboxed-module mg_dfe_dc --blackboxed-module mg_dfe_mixer \
  --blackboxed-module mg_dfe_cic --blackboxed-module mg_dfe_fir \
  --blackboxed-module mg_dfe_agc \
  gold/rtl/mg_pkg.sv gold/rtl/common/mg_mult.sv gold/rtl/common/mg_split_acc.sv \
  gold/rtl/dfe/mg_dfe_tables_pkg.sv gold/rtl/dfe/mg_dfe_dc.sv \
  gold/rtl/dfe/mg_dfe_mixer.sv gold/rtl/dfe/mg_dfe_cic.sv gold/rtl/dfe/mg_dfe_fir.sv \
  gold/rtl/dfe/mg_dfe_agc.sv gold/rtl/dfe/mg_dfe.sv
prep -top mg_dfe

[gate]
read_slang -DSYNTHESIS -I rtl/common --top mg_dfe \
  --blackboxed-module mg_dfe_dc --blackboxed-module mg_dfe_mixer \
  --blackboxed-module mg_dfe_cic --blackboxed-module mg_dfe_fir \
  --blackboxed-module mg_dfe_agc \
  rtl/mg_pkg.sv rtl/common/mg_mult.sv rtl/common/mg_split_acc.sv \
  rtl/dfe/mg_dfe_tables_pkg.sv rtl/dfe/mg_dfe_dc.sv \
  rtl/dfe/mg_dfe_mixer.sv rtl/dfe/mg_dfe_cic.sv rtl/dfe/mg_dfe_fir.sv \
  rtl/dfe/mg_dfe_agc.sv rtl/dfe/mg_dfe.sv
prep -top mg_dfe

[strategy sat]
use sat
depth 5
