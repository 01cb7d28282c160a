-F jt_acl_rtl.f
-GNUM_LISTS=16
-GLEVELS=4
-GLEVEL_SIZE=512
-GWAYS=8
-GROWS=256
-GRULE_IDS=1024
-GSPILL_ENTRIES=16
