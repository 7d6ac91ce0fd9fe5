+define+MG_BUILD_SMALL
-f dv/host_unit/host_large.f
