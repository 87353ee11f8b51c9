-GNUM_RANKS=1
-f dv/unit/fsp/fsp.f
