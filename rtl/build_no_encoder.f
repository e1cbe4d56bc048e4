+define+CRN_ENABLE_ENCODER=0
-f rtl/crn_top.f
