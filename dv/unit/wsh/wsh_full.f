+define+WSH_WASH_SETS=4096
+define+WSH_ORDERS=32768
+define+WSH_SYMBOLS=16384
-f dv/unit/wsh/wsh.f
