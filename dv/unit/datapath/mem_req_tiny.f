-f dv/unit/datapath/mem_req.f
-GTRACKERS=16
-GVICTIM_LINES=2
-GWRITE_TABLE=2
-GFAILED_TABLE=2
-GBLOCKED_READS=1
-GADDRESSES=6
-GSEED=3
