# Go-back-n proofs

[tasks]
sender
receiver
progress
buffers
lost_exp
wrap
lead_wrap
lead_rx_wrap

[options]
sender: mode prove
sender: depth 2
receiver: mode prove
receiver: depth 2
progress: mode prove
progress: depth 20
buffers: mode prove
buffers: depth 2
lost_exp: mode bmc
lost_exp: depth 14
wrap: mode cover
wrap: depth 26
lead_wrap: mode cover
lead_wrap: depth 34
lead_rx_wrap: mode cover
lead_rx_wrap: depth 54
timeout 600

[engines]
sender: smtbmc bitwuzla
receiver: smtbmc bitwuzla
progress: smtbmc bitwuzla
buffers: smtbmc bitwuzla
lost_exp: smtbmc bitwuzla
wrap: smtbmc yices
lead_wrap: smtbmc yices
lead_rx_wrap: smtbmc yices

[script]
sender: read_slang -DFORMAL -DSYNTHESIS -DMG_BUILD_SMALL --no-implicit-memories -I. --top mg_arq_formal \
receiver: read_slang -DFORMAL -DSYNTHESIS -DMG_BUILD_SMALL -DMG_ARQ_RECEIVER_ENV --no-implicit-memories -I. --top mg_arq_formal \
progress: read_slang -DFORMAL -DSYNTHESIS -DMG_BUILD_SMALL -DMG_ARQ_PROGRESS --no-implicit-memories -I. --top mg_arq_formal \
buffers: read_slang -DFORMAL -DSYNTHESIS -DMG_BUILD_SMALL --no-implicit-memories -I. --top mg_arq_formal \
lost_exp: read_slang -DFORMAL -DSYNTHESIS -DMG_BUILD_SMALL -DMG_ARQ_EXP_ONLY --no-implicit-memories -I. --top mg_arq_formal \
wrap: read_slang -DFORMAL -DSYNTHESIS -DMG_BUILD_SMALL -DMG_ARQ_WRAP --no-implicit-memories -I. --top mg_arq_formal \
lead_wrap: read_slang -DFORMAL -DSYNTHESIS -DMG_BUILD_SMALL -DMG_ARQ_LEAD=24 -DMG_ARQ_WRAP --no-implicit-memories -I. --top mg_arq_formal \
lead_rx_wrap: read_slang -DFORMAL -DSYNTHESIS -DMG_BUILD_SMALL -DMG_ARQ_LEAD=44 -DMG_ARQ_LEAD_RX -DMG_ARQ_WRAP --no-implicit-memories -I. --top mg_arq_formal \
  mg_pkg.sv mg_arq_pkg.sv mg_arq_xfer.sv mg_arq_tx.sv mg_arq_rx.sv mg_arq.sv \
  mg_tmr_reg.sv mg_tmr_gather.sv mg_arq_props.sv mg_arq_bind.sv mg_arq_formal.sv
prep -top mg_arq_formal
# Each unbounded task keeps its own checks. The buffer tasks keep the
# receiver checks too and prove them without the receiver assumptions, and
# take the sender checks, which the sender task proves in the same harness,
# as assumptions. lost_exp checks buffer_not_lost from reset with EXP
# frames alone. The wrap tasks cover sequence wrap under the lead-ins: lead_wrap
# leads 24 clocks, lead_rx_wrap 44 clocks with receive traffic alone.
select -set sender t:$check n:*window_kept* n:*new_frame_in_window* %u n:*vs_steps_on_send* %u n:*request_* %u n:*lemma_tx_* %u %i
select -set receiver t:$check n:*accept_in_order* n:*vr_* %u n:*nr_* %u n:*deliver_in_order* %u n:*lemma_rx_* %u %i
select -set buffers t:$check n:*ack_only_sent* n:*free_only_held* %u n:*deliver_once* %u n:*buffer_not_* %u n:*completion_once* %u n:*free_after_* %u n:*lemma_buf_* %u %i
sender: chformal -assert -remove @receiver @buffers %u
receiver: chformal -assert -remove @sender @buffers %u
progress: chformal -assert -remove @receiver @buffers %u
select -set lost t:$check n:*buffer_not_lost* %i
buffers: chformal -assert2assume @sender
lost_exp: chformal -assert -remove t:$check @lost %d
wrap: chformal -assert -remove t:$check
lead_wrap: chformal -assert -remove t:$check
lead_rx_wrap: chformal -assert -remove t:$check

[files]
rtl/mg_pkg.sv
rtl/common/mg_assert.svh
rtl/arq/mg_arq_pkg.sv
rtl/arq/mg_arq_xfer.sv
rtl/arq/mg_arq_tx.sv
rtl/arq/mg_arq_rx.sv
rtl/arq/mg_arq.sv
rtl/common/mg_tmr_gather.sv
formal/abstract/mg_tmr_reg.sv
formal/mg_arq_props.sv
formal/mg_arq_bind.sv
formal/mg_arq_formal.sv
