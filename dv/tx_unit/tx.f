rtl/mg_pkg.sv
-f rtl/common/common.f
-f rtl/tx/tx.f
