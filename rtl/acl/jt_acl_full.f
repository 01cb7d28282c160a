-F jt_acl_rtl.f
-GNUM_LISTS=256
-GLEVELS=4
-GLEVEL_SIZE=4096
-GWAYS=8
-GROWS=2048
-GRULE_IDS=8192
-GSPILL_ENTRIES=32
