+incdir+../../rtl/include
../../rtl/common/chd_skid.v
../../rtl/common/chd_fifo.v
../../rtl/common/chd_ram_1r1w.v
../../rtl/fp/chd_fp_add.v
../../rtl/fp/chd_fp_mul.v
../../rtl/fp/chd_fp_round.v
../../rtl/fp/chd_fp_i2f.v
../../rtl/fp/chd_fp_f2i.v
../../rtl/be/chd_walk_iter.v
../../rtl/be/chd_walk.v
../../rtl/be/chd_walk_ids.v
../../rtl/be/chd_pfetch_cache.v
../../rtl/common/chd_fifo_ram.v
../../rtl/be/chd_pfetch.v
../../rtl/be/chd_pfetch_read.v
../../rtl/be/chd_rast_bary.v
../../rtl/be/chd_rast_bary_mul.v
../../rtl/be/chd_rast_delay.v
../../rtl/be/chd_rast_delay_ram.v
../../rtl/be/chd_rast_mul.v
../../rtl/be/chd_rast_multiples.v
../../rtl/be/chd_rast_offsets.v
../../rtl/be/chd_rast_out.v
../../rtl/be/chd_rast_setup.v
../../rtl/be/chd_rast_setup_depth.v
../../rtl/be/chd_rast_setup_edge.v
../../rtl/be/chd_rast_block.v
../../rtl/be/chd_rast_quad.v
../../rtl/be/chd_rast.v
chd_be_front_bench.v
