+define+EW_TOP_CFG=EW_CFG_MINIMAL
-f rtl/ew_default.f
