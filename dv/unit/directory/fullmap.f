-f dv/unit/directory/tb.f
-GHOSTS=8
-GPOINTERS=8
-GDIR_WAYS=16
-GSEED=39
