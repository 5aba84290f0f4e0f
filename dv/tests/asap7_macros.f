+define+CHD_ASAP7_MACROS
-F ../../rtl/chd_common.f
asap7_macro_models.v
