-f rtl/crn_top.f
