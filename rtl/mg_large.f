rtl/mg_pkg.sv
-f rtl/common/common.f
-f rtl/ldd/ldd.f
-f rtl/tx/tx.f
-f rtl/dfe/dfe.f
-f rtl/acq/acq.f
-f rtl/trk/trk.f
-f rtl/dmp/dmp.f
-f rtl/cs/cs.f
-f rtl/arq/arq.f
-f rtl/mac/mac.f
-f rtl/buf/buf.f
-f rtl/host/host.f
rtl/mg_modem.sv
