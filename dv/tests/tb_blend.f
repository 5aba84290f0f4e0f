+incdir+../../rtl/include
../../rtl/common/chd_skid.v
../../rtl/common/chd_ram_1r1w.v
../../rtl/fp/chd_hp_mul.v
../../rtl/fp/chd_hp_add.v
../../rtl/fp/chd_hp_minmax.v
../../rtl/fp/chd_hp_to_unorm.v
../../rtl/be/chd_blend_sample.v
../../rtl/be/chd_blend_bank.v
../../rtl/be/chd_blend_window.v
../../rtl/be/chd_blend.v
