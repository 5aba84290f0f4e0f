/* verilator lint_off UNUSEDPARAM */
module chd_zs_tiles_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic [2*QUADS_PER_CLOCK-1:0] p_in_valid,
    input logic [2*QUADS_PER_CLOCK-1:0] p_in_test,
    input logic [2*QUADS_PER_CLOCK-1:0] p_in_set,
    input logic [2*QUADS_PER_CLOCK-1:0] p_in_bank,
    input logic [2*QUADS_PER_CLOCK-1:0] p_wr_valid,
    input logic [2*QUADS_PER_CLOCK-1:0] p_wr_set,
    input logic [2*QUADS_PER_CLOCK-1:0] p_wr_bank,
    input logic [1:0] wb_rd_grant,
    input logic [1:0] wb_wr_grant,
    input logic [1:0] rd_s0_set,
    input logic [1:0] wr_s0_set,
    input logic [1:0] zs_wb_rd_valid,
    input logic wb_idle
);
  /* verilator lint_on UNUSEDPARAM */

  localparam PIPES = 2 * QUADS_PER_CLOCK;
  localparam RAMS = 4;

  // no tile buffer takes two reads or two writes in one clock
  function automatic int reads(input int ram);
    int n = 0;
    for (int p = 0; p < PIPES; p++) begin
      if (p_in_valid[p] && p_in_test[p] && int'({p_in_set[p], p_in_bank[p]}) == ram) n++;
    end
    for (int b = 0; b < 2; b++) begin
      if (wb_rd_grant[b] && int'({rd_s0_set[b], b[0]}) == ram) n++;
    end
    return n;
  endfunction

  function automatic int writes(input int ram);
    int n = 0;
    for (int p = 0; p < PIPES; p++) begin
      if (p_wr_valid[p] && int'({p_wr_set[p], p_wr_bank[p]}) == ram) n++;
    end
    for (int b = 0; b < 2; b++) begin
      if (wb_wr_grant[b] && int'({wr_s0_set[b], b[0]}) == ram) n++;
    end
    return n;
  endfunction

  for (genvar r = 0; r < RAMS; r++) begin : g_ram
    a_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) reads(r) <= 1);
    a_one_write :
    assert property (@(posedge clk) disable iff (!rst_n) writes(r) <= 1);
  end

  // a read answers two cycles after its grant
  for (genvar b = 0; b < 2; b++) begin : g_bank
    a_read_latency :
    assert property (@(posedge clk) disable iff (!rst_n) wb_rd_grant[b] |-> ##2 zs_wb_rd_valid[b]);
    a_read_answered :
    assert property (@(posedge clk) disable iff (!rst_n) zs_wb_rd_valid[b] |-> $past(
        wb_rd_grant[b], 2
    ));
  end

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n) wb_idle |-> zs_wb_rd_valid == 0);

endmodule

bind chd_zs_tiles chd_zs_tiles_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_zs_tiles_checker (.*);
