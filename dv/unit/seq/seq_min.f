-f dv/unit/seq/seq.f
-GNUM_RANKS=1
