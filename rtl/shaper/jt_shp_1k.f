-F jt_shp_rtl.f
-GNUM_QUEUES=1024
-GCAL_SLOTS=1024
