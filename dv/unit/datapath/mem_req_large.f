-f dv/unit/datapath/mem_req.f
-GTRACKERS=128
-GVICTIM_LINES=16
-GWRITE_TABLE=64
-GFAILED_TABLE=16
-GBLOCKED_READS=8
-GADDRESSES=48
-GSEED=2
