-f dv/unit/datapath/mem_req.f
-GTRACKERS=32
-GVICTIM_LINES=5
-GWRITE_TABLE=7
-GFAILED_TABLE=3
-GBLOCKED_READS=3
-GADDRESSES=10
-GSEED=4
