/* verilator lint_off UNUSEDPARAM */
module chd_be_rate_monitor #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic rast_valid,
    input logic rast_ready,
    input logic [1:0] rast_kind,
    input logic rast_set,
    input logic [QUADS_PER_CLOCK-1:0] rast_quad_valid,
    input logic [QUADS_PER_CLOCK*$clog2(TILE_SIZE/2)-1:0] rast_quad_x,
    input logic [QUADS_PER_CLOCK*$clog2(TILE_SIZE/2)-1:0] rast_quad_y,
    input logic rast_begin_blocked,
    input logic rast_block_waiting,
    input logic rast_block_busy,
    input logic [2*(TILE_SIZE/8)*(TILE_SIZE/8)-1:0] zs_block_idle,
    input logic [2*(TILE_SIZE/8)*(TILE_SIZE/8)-1:0] blend_block_idle,
    input logic [2*(TILE_SIZE/8)*(TILE_SIZE/8)-1:0] wb_block_ready,
    input logic store_take,
    input logic [$clog2(TILE_SIZE/8)*2:0] store_sb,
    input logic store_done_valid,
    input logic [$clog2(TILE_SIZE/8)*2:0] store_done_sb,
    input logic store_busy,
    input logic m_be_wvalid,
    input logic m_be_wready
);
  /* verilator lint_on UNUSEDPARAM */

  localparam int QX_W = $clog2(TILE_SIZE / 2);
  localparam int BX_W = $clog2(TILE_SIZE / 8);
  localparam int SET_BLOCKS = 2 * (TILE_SIZE / 8) * (TILE_SIZE / 8);

  bit enabled;
  initial enabled = $test$plusargs("rate_monitor");

  // rast output cycles by cause, from the first quad to the last
  longint unsigned cycle;
  longint unsigned first_quad;
  longint unsigned last_quad;
  longint unsigned count_quads;
  longint unsigned count_zs_full;
  longint unsigned count_credit;
  longint unsigned count_block_ready;
  longint unsigned count_rast_busy;
  longint unsigned count_starved;
  longint unsigned count_w_beat;
  longint unsigned count_w_refused;
  longint unsigned count_w_empty_storing;
  longint unsigned count_tiles;
  longint unsigned count_start_ready;
  // tallies are kept per cycle and moved into the totals at each quad, so
  // the idle tail after the last quad is not counted
  longint unsigned run_zs_full;
  longint unsigned run_credit;
  longint unsigned run_block_ready;
  longint unsigned run_rast_busy;
  longint unsigned run_starved;
  longint unsigned run_start_ready;
  // a tile's begin token has left rast and none of its quads yet
  logic tile_open;

  // per block: cycle of the last quad in, of the retire (both units idle),
  // of the copy job and of the release, when the copy's last read has
  // returned; the next tile's ready bit rises with the block's clear
  longint unsigned last_in[SET_BLOCKS];
  longint unsigned retired[SET_BLOCKS];
  longint unsigned store_at[SET_BLOCKS];
  longint unsigned staged_at[SET_BLOCKS];
  logic [SET_BLOCKS-1:0] idle_q;
  logic [SET_BLOCKS-1:0] ready_q;
  logic [SET_BLOCKS-1:0] pending;
  longint unsigned sum_retire;
  longint unsigned sum_wait;
  longint unsigned sum_store;
  longint unsigned sum_ready;
  longint unsigned sum_cycle;
  longint unsigned blocks_done;
  int sample_left;

  wire quad_out = rast_valid && rast_ready && rast_kind == 2'd0 && |rast_quad_valid;
  wire begin_out = rast_valid && rast_ready && rast_kind == 2'd1;
  wire end_out = rast_valid && rast_ready && rast_kind == 2'd2;
  wire [SET_BLOCKS-1:0] idle_now = zs_block_idle & blend_block_idle;

  function automatic int block_of(input int lane);
    block_of = (int'(rast_set) << (2 * BX_W)) | (int'(rast_quad_y[lane*QX_W+2+:BX_W]) << BX_W) |
        int'(rast_quad_x[lane*QX_W+2+:BX_W]);
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
      first_quad <= 0;
      last_quad <= 0;
      count_quads <= 0;
      count_zs_full <= 0;
      count_credit <= 0;
      count_block_ready <= 0;
      count_rast_busy <= 0;
      count_starved <= 0;
      count_w_beat <= 0;
      count_w_refused <= 0;
      count_w_empty_storing <= 0;
      count_tiles <= 0;
      count_start_ready <= 0;
      run_start_ready <= 0;
      tile_open <= 1'b0;
      run_zs_full <= 0;
      run_credit <= 0;
      run_block_ready <= 0;
      run_rast_busy <= 0;
      run_starved <= 0;
      idle_q <= '1;
      ready_q <= '0;
      pending <= '0;
      sum_retire <= 0;
      sum_wait <= 0;
      sum_store <= 0;
      sum_ready <= 0;
      sum_cycle <= 0;
      blocks_done <= 0;
      sample_left <= 3 * SET_BLOCKS;
    end else if (enabled) begin
      cycle   <= cycle + 1;
      idle_q  <= idle_now;
      ready_q <= wb_block_ready;

      // rast output
      if (quad_out) begin
        if (first_quad == 0) first_quad <= cycle;
        last_quad <= cycle;
        count_quads <= count_quads + 1;
        count_zs_full <= count_zs_full + run_zs_full;
        count_credit <= count_credit + run_credit;
        count_block_ready <= count_block_ready + run_block_ready;
        count_rast_busy <= count_rast_busy + run_rast_busy;
        count_starved <= count_starved + run_starved;
        count_start_ready <= count_start_ready + run_start_ready;
        run_start_ready <= 0;
        run_zs_full <= 0;
        run_credit <= 0;
        run_block_ready <= 0;
        run_rast_busy <= 0;
        run_starved <= 0;
      end else if (first_quad != 0) begin
        if (rast_valid && !rast_ready) run_zs_full <= run_zs_full + 1;
        else if (rast_begin_blocked) run_credit <= run_credit + 1;
        else if (rast_block_waiting) begin
          run_block_ready <= run_block_ready + 1;
          if (tile_open) run_start_ready <= run_start_ready + 1;
        end else if (rast_block_busy) run_rast_busy <= run_rast_busy + 1;
        else run_starved <= run_starved + 1;
      end

      // tile starts
      if (begin_out) begin
        tile_open   <= 1'b1;
        count_tiles <= count_tiles + 1;
      end else if (quad_out || end_out) begin
        tile_open <= 1'b0;
      end

      if (first_quad != 0) begin
        if (m_be_wvalid && m_be_wready) count_w_beat <= count_w_beat + 1;
        else if (m_be_wvalid) count_w_refused <= count_w_refused + 1;
        else if (store_busy) count_w_empty_storing <= count_w_empty_storing + 1;
      end

      // block events
      for (int l = 0; l < QUADS_PER_CLOCK; l++) begin
        if (rast_valid && rast_ready && rast_kind == 2'd0 && rast_quad_valid[l]) begin
          last_in[block_of(l)] <= cycle;
          pending[block_of(l)] <= 1'b1;
        end
      end
      for (int b = 0; b < SET_BLOCKS; b++) begin
        if (idle_now[b] && !idle_q[b]) retired[b] <= cycle;
        if (wb_block_ready[b] && !ready_q[b] && pending[b]) begin
          pending[b] <= 1'b0;
          blocks_done <= blocks_done + 1;
          sum_retire <= sum_retire + (retired[b] - last_in[b]);
          sum_wait <= sum_wait + (store_at[b] - retired[b]);
          sum_store <= sum_store + (staged_at[b] - store_at[b]);
          sum_ready <= sum_ready + (cycle - staged_at[b]);
          sum_cycle <= sum_cycle + (cycle - last_in[b]);
          if (sample_left > 0 && cycle > 20000) begin
            sample_left <= sample_left - 1;
            $display(
                "RATE block %0d: last quad %0d, retired +%0d, copy +%0d, released +%0d, ready +%0d",
                b, last_in[b], retired[b] - last_in[b], store_at[b] - last_in[b],
                staged_at[b] - last_in[b], cycle - last_in[b]);
          end
        end
      end
      if (store_take) store_at[store_sb] <= cycle;
      if (store_done_valid) staged_at[store_done_sb] <= cycle;
    end
  end

  final begin
    if (enabled && first_quad != 0) begin
      $display("RATE window %0d cycles, quad beats %0d", last_quad - first_quad + 1, count_quads);
      $display(
          "RATE rast stalls: zs full %0d, tile credit %0d, block ready %0d, rast busy %0d, starved %0d",
          count_zs_full, count_credit, count_block_ready, count_rast_busy, count_starved);
      $display(
          "RATE tile starts: %0d tiles, rast waits %0d cycles at them (tile credit %0d, block ready before the first quad %0d)",
          count_tiles, count_credit + count_start_ready, count_credit, count_start_ready);
      $display("RATE write data: beats %0d, refused %0d, no beat while storing %0d", count_w_beat,
               count_w_refused, count_w_empty_storing);
      if (blocks_done != 0) begin
        $display(
            "RATE per block, mean cycles over %0d blocks: last quad to retire %0d, retire to copy %0d, copy to release %0d, release to ready %0d, last quad to ready %0d",
            blocks_done, sum_retire / blocks_done, sum_wait / blocks_done, sum_store / blocks_done,
            sum_ready / blocks_done, sum_cycle / blocks_done);
      end
    end
  end

endmodule

bind chd_be chd_be_rate_monitor #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_be_rate_monitor (
    .clk(clk),
    .rst_n(rst_n),
    .rast_valid(rast_valid),
    .rast_ready(rast_ready),
    .rast_kind(rast_kind),
    .rast_set(rast_set),
    .rast_quad_valid(rast_quad_valid),
    .rast_quad_x(rast_quad_x),
    .rast_quad_y(rast_quad_y),
    .rast_begin_blocked(u_rast.u_out.begin_blocked),
    .rast_block_waiting(u_rast.u_block.valid_s4 & u_rast.u_block.waiting_s4),
    .rast_block_busy(~u_rast.u_block.idle),
    .zs_block_idle(zs_block_idle),
    .blend_block_idle(blend_block_idle),
    .wb_block_ready(wb_block_ready),
    .store_take(u_wb.store_valid & u_wb.store_ready),
    .store_sb({u_wb.store_set, u_wb.store_block}),
    .store_done_valid(u_wb.store_done_valid),
    .store_done_sb({u_wb.store_done_set, u_wb.store_done_block}),
    .store_busy(|u_wb.store_busy),
    .m_be_wvalid(m_be_wvalid),
    .m_be_wready(m_be_wready)
);
