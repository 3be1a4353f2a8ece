-f dv/unit/directory/tb.f
-GHOSTS=64
-GPOINTERS=1
-GDIR_WAYS=4
-GSEED=59
