+define+OC_BUILD_INFERENCE
-F oc_sm_rtl.f
