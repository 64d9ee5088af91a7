-F oc_sm_rtl.f
