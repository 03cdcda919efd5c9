+define+FL2_CFG_SMALL
-F fl2_rtl.f
