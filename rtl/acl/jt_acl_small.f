-F jt_acl_rtl.f
-GNUM_LISTS=4
-GLEVELS=2
-GLEVEL_SIZE=16
-GWAYS=4
-GROWS=8
-GRULE_IDS=64
-GSPILL_ENTRIES=4
