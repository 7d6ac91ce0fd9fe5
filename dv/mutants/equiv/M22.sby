# Mutant M22 in mg_trk_carrier
#
# The mutant changes only the value that a start writes into the lock count.
# This proof shows, on the mutated copy in the current folder, that the value
# written by a start is never read before a hold or a load clears it, so the
# mutant behaves exactly as the design for every input.

[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang -DSYNTHESIS -DFORMAL -I. --top mg_trk_carrier_unread \
  mg_pkg.sv mg_trk_tables_pkg.sv mg_trk_carrier.sv M22_unread.sv
prep -top mg_trk_carrier_unread

[files]
rtl/mg_pkg.sv
rtl/common/mg_assert.svh
rtl/trk/mg_trk_tables_pkg.sv
rtl/trk/mg_trk_carrier.sv
dv/mutants/equiv/M22_unread.sv
