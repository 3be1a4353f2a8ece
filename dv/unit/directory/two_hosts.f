-f dv/unit/directory/tb.f
-GHOSTS=2
-GPOINTERS=2
-GDIR_WAYS=4
-GSEED=28
