-f dv/unit/datapath/snoop_engine.f
-GHOSTS=64
-GTRACKERS=256
-GSEED=2
