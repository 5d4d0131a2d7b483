+define+LMJ_TB_CROSS
-f dv/dwt_spectral/tb.f
