-f dv/unit/datapath/snoop_engine.f
-GHOSTS=2
-GTRACKERS=16
-GSEED=4
