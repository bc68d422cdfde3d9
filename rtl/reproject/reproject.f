-f rtl/common/macros.f
-f rtl/reproject/reproject_syn.f
