-F jt_shp_rtl.f
-GNUM_QUEUES=512
-GCAL_SLOTS=512
