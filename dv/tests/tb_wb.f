+incdir+../../rtl/include
../../rtl/common/chd_skid.v
../../rtl/common/chd_fifo.v
../../rtl/common/chd_fault_arb.v
../../rtl/common/chd_ram_1r1w.v
../../rtl/common/chd_fifo_ram.v
../../rtl/fp/chd_fp_add.v
../../rtl/fp/chd_hp_mul.v
../../rtl/fp/chd_hp_add.v
../../rtl/fp/chd_hp_minmax.v
../../rtl/fp/chd_hp_to_unorm.v
../../rtl/fp/chd_hp_to_fp32.v
../../rtl/fp/chd_hp_from_fp32.v
../../rtl/be/chd_blend_sample.v
../../rtl/be/chd_blend_bank.v
../../rtl/be/chd_blend_window.v
../../rtl/be/chd_blend.v
../../rtl/be/chd_wb_resolve.v
../../rtl/be/chd_wb_intake.v
../../rtl/be/chd_wb_tiles.v
../../rtl/be/chd_wb_passes.v
../../rtl/be/chd_wb_blocks.v
../../rtl/be/chd_wb_check.v
../../rtl/be/chd_wb_store.v
../../rtl/be/chd_wb_store_job.v
../../rtl/be/chd_wb_store_copy.v
../../rtl/be/chd_wb_store_seq.v
../../rtl/be/chd_wb_beat.v
../../rtl/be/chd_wb_drain.v
../../rtl/be/chd_wb_chunks.v
../../rtl/be/chd_wb_load.v
../../rtl/be/chd_wb.v
chd_wb_bench.v
