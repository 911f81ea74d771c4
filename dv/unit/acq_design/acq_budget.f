+define+LMK_ACQ_BUDGET
-f dv/unit/acq_design/acq_design.f
