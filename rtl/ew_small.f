+define+EW_TOP_CFG=EW_CFG_SMALL
-f rtl/ew_default.f
