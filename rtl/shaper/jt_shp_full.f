-F jt_shp_rtl.f
-GNUM_QUEUES=4096
-GCAL_SLOTS=4096
