-F jt_shp_rtl.f
-GNUM_QUEUES=64
-GCAL_SLOTS=64
