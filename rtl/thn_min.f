-f rtl/thn.f
-GNUM_RANKS=1
-GPER_BIT_DESKEW=0
-GINBAND_TRACKING=0
