-F macros/oc_macros.f
