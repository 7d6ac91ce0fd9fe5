rtl/host/mg_host_pkg.sv
rtl/host/mg_host_axil.sv
rtl/host/mg_host_regs.sv
rtl/host/mg_host_cfg.sv
rtl/host/mg_host_counters.sv
rtl/host/mg_host_snap.sv
rtl/host/mg_host_ring.sv
rtl/host/mg_host_dma_rd.sv
rtl/host/mg_host_dma_wr.sv
rtl/host/mg_host_xfer.sv
rtl/host/mg_host_fetch.sv
rtl/host/mg_host_track.sv
rtl/host/mg_host_rx.sv
rtl/host/mg_host.sv
