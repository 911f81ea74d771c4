+define+LMK_ACQ_WRAP
-f dv/unit/acq_design/acq_design.f
