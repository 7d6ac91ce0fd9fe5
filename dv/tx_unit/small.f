+define+MG_BUILD_SMALL
-f dv/tx_unit/tx.f
