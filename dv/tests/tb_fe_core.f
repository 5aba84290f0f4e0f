+incdir+../../rtl/include
../../rtl/common/chd_skid.v
../../rtl/common/chd_fifo.v
../../rtl/common/chd_ram_1p.v
../../rtl/common/chd_ram_1r1w.v
../../rtl/common/chd_axi_wr_arb.v
../../rtl/common/chd_axi_rd_arb.v
../../rtl/fp/chd_fp_i2f.v
../../rtl/fp/chd_fp_mul.v
../../rtl/fp/chd_fp_round.v
../../rtl/fp/chd_fp_add.v
../../rtl/fp/chd_fp_recip.v
../../rtl/fp/chd_fp_recip_seed.v
../../rtl/fe/chd_setup.v
../../rtl/fe/chd_setup_cross.v
../../rtl/fe/chd_setup_decide.v
../../rtl/fe/chd_setup_record.v
../../rtl/fe/chd_setup_writer.v
../../rtl/fe/chd_bin.v
../../rtl/fe/chd_bin_cover.v
../../rtl/fe/chd_mask.v
../../rtl/fe/chd_mask_wcb.v
../../rtl/fe/chd_mask_pick.v
../../rtl/fe/chd_mask_evict.v
../../rtl/fe/chd_mask_fill.v
../../rtl/fe/chd_mask_coarse.v
chd_fe_core_bench.v
