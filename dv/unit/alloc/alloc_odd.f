+define+ALLOC_ORDERS=40
-f dv/unit/alloc/alloc.f
