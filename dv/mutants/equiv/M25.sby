# Mutant M25 in mg_ldd_front
#
# The mutant adds one pass to the loop that reads the signs of the previous
# iteration, for edge number EDGES. Every use of those signs waits for an
# active pass. This proof shows, on the mutated copy in the current folder,
# that an active pass never holds edge number EDGES or above, because the
# sequencer issues only edges of its schedule tables, so the extra pass never
# matches and the mutant behaves exactly as the design.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL --unroll-limit=1000000 -I. --top mg_ldd_edges \
  --blackboxed-module mg_secded_dec \
  mg_pkg.sv mg_ldpc_tables_pkg.sv mg_secded_pkg.sv mg_ram_pkg.sv mg_secded_dec.sv \
  mg_ldd_pkg.sv mg_ldd_rotate.sv mg_ldd_ctrl.sv mg_ldd_front.sv M25_edges.sv
prep -top mg_ldd_edges
# The SECDED decoders only check data, so their outputs are left free
cutpoint -blackbox

[files]
rtl/mg_pkg.sv
rtl/common/mg_assert.svh
rtl/common/mg_ldpc_tables_pkg.sv
rtl/common/mg_secded_pkg.sv
rtl/common/mg_ram_pkg.sv
rtl/common/mg_secded_dec.sv
rtl/ldd/mg_ldd_pkg.sv
rtl/ldd/mg_ldd_rotate.sv
rtl/ldd/mg_ldd_ctrl.sv
rtl/ldd/mg_ldd_front.sv
dv/mutants/equiv/M25_edges.sv
