+define+IPN_TB_READ_PATH_EN=0
-f dv/tb/tb.f
