-F jt_rtl.f
-GNUM_METERS=16
-GTIME_W=20
-GIDLE_GAP=16
