+incdir+../../rtl/include
../../rtl/common/chd_skid.v
../../rtl/common/chd_ram_1r1w.v
../../rtl/fp/chd_fp_recip_seed.v
../../rtl/fp/chd_fp_mul.v
../../rtl/fp/chd_fp_round.v
../../rtl/fp/chd_fp_add.v
../../rtl/fp/chd_fp_i2f.v
../../rtl/fp/chd_fp_f2i.v
../../rtl/fp/chd_fp_recip.v
../../rtl/fe/chd_clip_vertex.v
../../rtl/fe/chd_clip_assemble.v
../../rtl/fe/chd_clip_expand.v
../../rtl/fe/chd_clip_polygon.v
../../rtl/fe/chd_clip_polygon_buffer.v
../../rtl/fe/chd_clip_polygon_distance.v
../../rtl/fe/chd_clip_polygon_edge.v
../../rtl/fe/chd_clip_polygon_fan.v
../../rtl/fe/chd_clip_intersect.v
../../rtl/fe/chd_clip_distance.v
../../rtl/fe/chd_clip.v
