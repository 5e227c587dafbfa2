-f rtl/ppr_rtl.f
-f rtl/common/macros.f
