-f dv/unit/tag/tag.f
-GNUM_SETS=2
-GNUM_WAYS=4
