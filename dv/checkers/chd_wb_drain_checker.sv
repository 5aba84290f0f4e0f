module chd_wb_drain_checker (
    input logic clk,
    input logic rst_n,
    input logic fe_abort,
    input logic commit_valid,
    input logic ram_wr_valid,
    input logic [6:0] ram_wr_addr,
    input logic ram_rd_en,
    input logic [6:0] ram_rd_addr,
    input logic [31:0] chunk_release
);

  // Each store buffer beat is marked written from the clock after its write
  // and read once the drain has fetched it, until its chunk is freed. A read
  // in the clock of the write would return the old beat, so a beat is read
  // only when marked written, and is never written again once read.
  logic [127:0] written;
  logic [127:0] fetched;
  logic abort_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written <= '0;
      fetched <= '0;
      abort_q <= 1'b0;
    end else begin
      abort_q <= fe_abort;
      if (abort_q && !fe_abort) begin
        written <= '0;
        fetched <= '0;
      end else begin
        for (int c = 0; c < 32; c++) begin
          if (chunk_release[c]) begin
            written[4*c+:4] <= '0;
            fetched[4*c+:4] <= '0;
          end
        end
        if (ram_wr_valid) written[ram_wr_addr] <= 1'b1;
        if (ram_rd_en) fetched[ram_rd_addr] <= 1'b1;
      end
    end
  end

  a_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) ram_rd_en |-> written[ram_rd_addr]);
  a_write_unread :
  assert property (@(posedge clk) disable iff (!rst_n) ram_wr_valid |-> !fetched[ram_wr_addr]);

  // a burst's commit arrives a clock ahead of its last write
  a_commit_write :
  assert property (@(posedge clk) disable iff (!rst_n) commit_valid |=> ram_wr_valid);

endmodule

bind chd_wb_drain chd_wb_drain_checker u_chd_wb_drain_checker (.*);
