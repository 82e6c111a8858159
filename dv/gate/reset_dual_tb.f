+define+BFA_DUAL_DIE
-f dv/gate/reset_tb.f
