-F jt_rtl.f
-GNUM_METERS=32768
-GTIME_W=32
-GIDLE_GAP=1024
