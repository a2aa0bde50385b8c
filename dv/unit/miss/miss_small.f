-f dv/unit/miss/miss.f
-GNUM_MSHRS=2
