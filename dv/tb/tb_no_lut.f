+define+IPN_TB_LUT_WINDOW_EN=0
-f dv/tb/tb.f
