+define+CRN_ENABLE_STATS=0
-f rtl/crn_top.f
