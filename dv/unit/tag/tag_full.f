-f dv/unit/tag/tag.f
-GRANDOM_OPS=3000
-GBANK_ID=3
