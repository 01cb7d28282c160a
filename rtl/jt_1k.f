-F jt_rtl.f
-GNUM_METERS=1024
-GTIME_W=32
-GIDLE_GAP=1024
