-f dv/unit/datapath/data_array.f
-GCACHE_SETS=256
-GCACHE_WAYS=12
-GDATA_BANKS=8
-GSEED=4
