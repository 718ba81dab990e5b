+define+ALLOC_ORDERS=32768
-f dv/unit/alloc/alloc.f
