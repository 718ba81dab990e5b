+define+WOT_ORDERS=64
+define+WOT_INDEX_SETS=64
-f dv/unit/wot/wot.f
