-f dv/unit/eye/eye.f
-GPER_BIT_DESKEW=0
