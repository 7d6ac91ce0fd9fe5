# Frame store ownership proofs

[tasks]
core
ownership
core_large
ownership_large

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc bitwuzla

[script]
core: read_slang -DFORMAL -DSYNTHESIS -DMG_BUILD_SMALL -I. --top mg_buf_formal \
ownership: read_slang -DFORMAL -DSYNTHESIS -DMG_BUILD_SMALL -I. --top mg_buf_formal \
core_large: read_slang -DFORMAL -DSYNTHESIS --unroll-limit=100000 -I. --top mg_buf_formal \
ownership_large: read_slang -DFORMAL -DSYNTHESIS --unroll-limit=100000 -I. --top mg_buf_formal \
  mg_pkg.sv mg_ram_pkg.sv mg_secded_pkg.sv mg_fifo.sv mg_ram_sp.sv \
  mg_secded_enc.sv mg_secded_dec.sv mg_secded_39_32_enc.sv mg_secded_39_32_dec.sv \
  fakeram7_2048x39.sv mg_buf.sv mg_buf_props.sv mg_buf_bind.sv mg_buf_formal.sv
prep -top mg_buf_formal
# The ownership task assumes the invariants that the core task proves
select -set ownership t:$check n:*owner_change_accepted* n:*alloc_takes_free* %u n:*alloc_in_range* %u n:*release_listed_or_pending* %u n:*release_kept* %u n:*free_entry_once* %u %i
core: chformal -assert -remove @ownership
core_large: chformal -assert -remove @ownership
ownership: chformal -assert2assume t:$check @ownership %d
ownership_large: chformal -assert2assume t:$check @ownership %d

[files]
rtl/mg_pkg.sv
rtl/common/mg_assert.svh
rtl/common/mg_ram_pkg.sv
rtl/common/mg_secded_pkg.sv
rtl/common/mg_fifo.sv
rtl/common/mg_ram_sp.sv
rtl/common/mg_secded_enc.sv
rtl/common/mg_secded_39_32_enc.sv
rtl/common/mg_secded_39_32_dec.sv
rtl/buf/mg_buf.sv
formal/abstract/fakeram7_2048x39.sv
formal/abstract/mg_secded_dec.sv
formal/mg_buf_props.sv
formal/mg_buf_bind.sv
formal/mg_buf_formal.sv
