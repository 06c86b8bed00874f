-GNUM_VI=32
-GNUM_TRACK=128
-GNUM_PATH=4
-GNUM_DEDUP=512
-GNUM_MSG=32
-GNUM_RCHUNK=16
-GNUM_SERVED=16
-F kh_nic.f
