// sur_map at layout size
-GACCOUNTS=1024
-GGROUPS=256
-GLIMITS=256
