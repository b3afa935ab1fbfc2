+define+IPN_TB_DOORBELL_EN=0
-f dv/tb/tb.f
