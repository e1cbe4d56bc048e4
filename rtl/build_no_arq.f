+define+CRN_ENABLE_ARQ=0
-f rtl/crn_top.f
