+incdir+include
common/chd_skid.v
common/chd_fifo.v
common/chd_fault_arb.v
common/chd_ram_1p.v
common/chd_ram_1r1w.v
common/chd_axi_wr_arb.v
common/chd_axi_rd_arb.v
fp/chd_fp_add.v
fp/chd_fp_mul.v
fp/chd_fp_round.v
fp/chd_fp_i2f.v
fp/chd_fp_f2i.v
fp/chd_fp_recip.v
fp/chd_fp_recip_seed.v
fe/chd_cmd.v
fe/chd_cmd_regs.v
fe/chd_cmd_fetch.v
fe/chd_cmd_decode.v
fe/chd_clip.v
fe/chd_clip_assemble.v
fe/chd_clip_expand.v
fe/chd_clip_polygon.v
fe/chd_clip_polygon_buffer.v
fe/chd_clip_polygon_distance.v
fe/chd_clip_polygon_edge.v
fe/chd_clip_polygon_fan.v
fe/chd_clip_intersect.v
fe/chd_clip_distance.v
fe/chd_clip_vertex.v
fe/chd_setup.v
fe/chd_setup_cross.v
fe/chd_setup_decide.v
fe/chd_setup_record.v
fe/chd_setup_writer.v
fe/chd_bin.v
fe/chd_bin_cover.v
fe/chd_mask.v
fe/chd_mask_wcb.v
fe/chd_mask_pick.v
fe/chd_mask_evict.v
fe/chd_mask_fill.v
fe/chd_mask_coarse.v
fe/chd_fe_faults.v
fe/chd_fe.v
