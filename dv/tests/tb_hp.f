+incdir+../../rtl/include
../../rtl/fp/chd_hp_mul.v
../../rtl/fp/chd_hp_add.v
../../rtl/fp/chd_hp_minmax.v
../../rtl/fp/chd_hp_from_unorm.v
../../rtl/fp/chd_hp_to_unorm.v
../../rtl/fp/chd_hp_to_fp32.v
../../rtl/fp/chd_hp_from_fp32.v
chd_hp_bench.v
