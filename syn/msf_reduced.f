-f rtl/msf_large.f
-GNUM_LAYERS=4
-GNUM_STRIPS=64
-GNUM_PORTS=2
-GNUM_SLOPES=4
-GNUM_BINS=16
-GNUM_SEGMENTS=2
-GLINK_W=16
-GHB_SLOTS=8
