-f dv/unit/datapath/data_array.f
-GCACHE_SETS=4096
-GCACHE_WAYS=16
-GDATA_BANKS=8
-GSEED=2
