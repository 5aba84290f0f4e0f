+incdir+include
common/chd_skid.v
common/chd_fifo.v
common/chd_fault_arb.v
common/chd_ram_1p.v
common/chd_ram_1r1w.v
common/chd_reset_sync.v
common/chd_axi_wr_arb.v
common/chd_axi_rd_arb.v
