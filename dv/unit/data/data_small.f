-f dv/unit/data/data.f
-GNUM_SETS=2
-GNUM_WAYS=4
