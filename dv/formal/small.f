+define+MG_BUILD_SMALL
