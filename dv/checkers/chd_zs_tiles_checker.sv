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
    input logic [2*QUADS_PER_CLOCK-1:0] p_s1_test,
    input logic [2*QUADS_PER_CLOCK-1:0] p_s1_set,
    input logic [2*QUADS_PER_CLOCK-1:0] p_s1_bank,
    input logic [3:0] pipe_owns,
    input logic [1:0] rd_s0_valid,
    input logic [1:0] rd_s0_set,
    input logic [3:0] wb_read_claim,
    input logic [3:0] wb_read_claim_next,
    input logic [1:0] wb_wr_grant,
    input logic [1:0] wr_s0_set,
    input logic [1:0] zs_wb_rd_valid,
    input logic [1:0] zs_wb_wr_done,
    input logic wb_idle
);
  /* verilator lint_on UNUSEDPARAM */

  localparam PIPES = 2 * QUADS_PER_CLOCK;
  localparam RAMS = 4;

  // no tile buffer takes two reads in one clock, copy reads included
  function automatic int reads(input int ram);
    int n = 0;
    for (int p = 0; p < PIPES; p++) begin
      if (p_in_valid[p] && p_in_test[p] && int'({p_in_set[p], p_in_bank[p]}) == ram) n++;
    end
    for (int b = 0; b < 2; b++) begin
      if (rd_s0_valid[b] && int'({rd_s0_set[b], b[0]}) == ram) n++;
    end
    return n;
  endfunction

  // one pipe at most owns a buffer's write in stage 1
  function automatic int owners(input int ram);
    int n = 0;
    for (int p = 0; p < PIPES; p++) begin
      if (p_s1_test[p] && int'({p_s1_set[p], p_s1_bank[p]}) == ram) n++;
    end
    return n;
  endfunction

  for (genvar r = 0; r < RAMS; r++) begin : g_ram
    a_one_read :
    assert property (@(posedge clk) disable iff (!rst_n) reads(r) <= 1);
    a_one_owner :
    assert property (@(posedge clk) disable iff (!rst_n) owners(r) <= 1);
    a_owner_read :
    assert property (@(posedge clk) disable iff (!rst_n) pipe_owns[r] == (owners(r) == 1));
  end

  for (genvar b = 0; b < 2; b++) begin : g_bank
    // a copy read answers two cycles after it leaves the skid, never waiting
    a_read_latency :
    assert property (@(posedge clk) disable iff (!rst_n) rd_s0_valid[b] |-> ##2 zs_wb_rd_valid[b]);
    a_read_answered :
    assert property (@(posedge clk) disable iff (!rst_n) zs_wb_rd_valid[b] |-> $past(
        rd_s0_valid[b], 2
    ));

    // a load write is done two cycles after its grant, the clock after its ram write
    a_load_owner :
    assert property (@(posedge clk) disable iff (!rst_n) wb_wr_grant[b] |-> !pipe_owns[{
      wr_s0_set[b], b[0]
    }]);
    a_done_latency :
    assert property (@(posedge clk) disable iff (!rst_n) wb_wr_grant[b] |-> ##2 zs_wb_wr_done[b]);
    a_done_once :
    assert property (@(posedge clk) disable iff (!rst_n) zs_wb_wr_done[b] |-> $past(
        wb_wr_grant[b], 2
    ));
  end

  // a copy read's claim on its ram is known a clock ahead
  a_claim_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    rst_n |=> wb_read_claim == $past(wb_read_claim_next));

  a_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_idle |-> zs_wb_rd_valid == 0 && zs_wb_wr_done == 0);

endmodule

bind chd_zs_tiles chd_zs_tiles_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_zs_tiles_checker (.*);
