; kill_admission.s: nothing to do before the kill lands
        NOP
        EXIT
