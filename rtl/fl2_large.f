-F fl2_rtl.f
