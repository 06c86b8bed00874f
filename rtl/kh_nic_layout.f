-GNUM_VI=16
-GNUM_TRACK=32
-GNUM_PATH=2
-GNUM_DEDUP=64
-GNUM_MSG=8
-GNUM_RCHUNK=4
-GNUM_SERVED=8
-GNUM_SETS=16
-GNUM_REC=16
-GNUM_ENT=16
-F kh_nic.f
