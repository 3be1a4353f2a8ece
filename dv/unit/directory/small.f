-f dv/unit/directory/tb.f
-GHOSTS=4
-GPOINTERS=4
-GDIR_WAYS=8
-GSEED=12
