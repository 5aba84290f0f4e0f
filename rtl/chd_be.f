+incdir+include
common/chd_skid.v
common/chd_fifo.v
common/chd_fault_arb.v
common/chd_ram_1p.v
common/chd_ram_1r1w.v
common/chd_reset_sync.v
common/chd_axi_wr_arb.v
common/chd_axi_rd_arb.v
fp/chd_fp_add.v
fp/chd_fp_f2i.v
fp/chd_fp_i2f.v
fp/chd_fp_mul.v
fp/chd_fp_round.v
fp/chd_fp_recip.v
fp/chd_fp_recip_seed.v
fp/chd_hp_add.v
fp/chd_hp_from_fp32.v
fp/chd_hp_minmax.v
fp/chd_hp_mul.v
fp/chd_hp_to_fp32.v
fp/chd_hp_to_unorm.v
be/chd_be.v
be/chd_blend.v
be/chd_blend_bank.v
be/chd_blend_window.v
be/chd_blend_sample.v
be/chd_order.v
be/chd_order_bank.v
be/chd_order_list.v
be/chd_order_pick.v
be/chd_pfetch.v
be/chd_pfetch_cache.v
common/chd_fifo_ram.v
be/chd_pfetch_read.v
be/chd_rast.v
be/chd_rast_bary.v
be/chd_rast_bary_mul.v
be/chd_rast_block.v
be/chd_rast_delay.v
be/chd_rast_delay_ram.v
be/chd_rast_mul.v
be/chd_rast_multiples.v
be/chd_rast_offsets.v
be/chd_rast_out.v
be/chd_rast_quad.v
be/chd_rast_setup.v
be/chd_rast_setup_depth.v
be/chd_rast_setup_edge.v
be/chd_walk.v
be/chd_walk_ids.v
be/chd_walk_iter.v
be/chd_wb.v
be/chd_wb_beat.v
be/chd_wb_drain.v
be/chd_wb_chunks.v
be/chd_wb_check.v
be/chd_wb_load.v
be/chd_wb_resolve.v
be/chd_wb_store.v
be/chd_wb_store_job.v
be/chd_wb_store_copy.v
be/chd_wb_store_seq.v
be/chd_wb_intake.v
be/chd_wb_tiles.v
be/chd_wb_passes.v
be/chd_wb_blocks.v
be/chd_zs.v
be/chd_zs_early.v
be/chd_zs_blend_out.v
be/chd_zs_blocks.v
be/chd_zs_lane.v
be/chd_zs_order_out.v
be/chd_zs_positions.v
be/chd_zs_retire.v
be/chd_zs_test.v
be/chd_zs_tiles.v
