+define+WOT_ORDERS=128
+define+WOT_INDEX_SETS=16
-f dv/unit/wot/wot.f
