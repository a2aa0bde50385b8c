-f dv/unit/tag/tag.f
-GNUM_SETS=16
-GNUM_WAYS=4
-GBANK_ID=2
