+define+FL2_CFG_FORMAL
-F fl2_rtl.f
