+define+WH_BUILD_SMALL
-F wh_ifu_large.f
