-f dv/unit/miss/miss.f
-GREAD_ERROR_PERMILLE=40
-GWRITE_ERROR_PERMILLE=80
-GRESET_AT=4001
-GFILL_TAKE_PERCENT=10
