+incdir+../../rtl/include
../../rtl/fp/chd_fp_recip_seed.v
../../rtl/fp/chd_fp_mul.v
../../rtl/fp/chd_fp_round.v
../../rtl/fp/chd_fp_add.v
../../rtl/fp/chd_fp_i2f.v
../../rtl/fp/chd_fp_f2i.v
../../rtl/fp/chd_fp_recip.v
chd_fp_bench.sv
