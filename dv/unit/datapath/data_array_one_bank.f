-f dv/unit/datapath/data_array.f
-GCACHE_SETS=64
-GCACHE_WAYS=4
-GDATA_BANKS=1
-GSEED=3
