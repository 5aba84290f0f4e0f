// the unit's whole parameter set is bound, whether used here or not
/* verilator lint_off UNUSEDPARAM */
module chd_bin_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    /* verilator lint_on UNUSEDPARAM */
    input logic clk,
    input logic rst_n,
    input logic abort_q,
    input logic btok_ready,
    input logic setup_grant_valid,
    input logic bin_grant_ready,
    input logic bin_grant_buffer,
    input logic mrec_valid,
    input logic mrec_ready,
    input logic mrec_kind,
    input logic mrec_buffer,
    input logic [$clog2(PASS_PRIMS)-1:0] mrec_id,
    input logic [$clog2((2048 / TILE_SIZE) * (2048 / TILE_SIZE) / 8)-1:0] mrec_block,
    input logic [7:0] mrec_tiles,
    input logic fe_pass_valid,
    input logic fe_pass_ready,
    input logic fe_pass_buffer,
    input logic [7:0] fe_pass_number,
    input logic be_release_valid,
    input logic be_release_buffer,
    input logic [1:0] bin_free,
    input logic [1:0] state[0:1],
    input logic fe_fault_report,
    input logic fault_held,
    input logic running
);

  localparam [1:0] BUF_FREE = 2'd0;
  localparam [1:0] BUF_READY = 2'd2;
  localparam [1:0] BUF_RENDERING = 2'd3;

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !mrec_valid && !fe_pass_valid &&
      !bin_grant_ready && bin_free == 2'b00);

  a_mrec_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort_q)
      mrec_valid && !mrec_ready |=> mrec_valid &&
      $stable(
      {mrec_kind, mrec_buffer, mrec_id, mrec_block, mrec_tiles}
  ));
  a_pass_hold :
  assert property (@(posedge clk) disable iff (!rst_n || abort_q)
      fe_pass_valid && !fe_pass_ready |=> fe_pass_valid && $stable(
      {fe_pass_buffer, fe_pass_number}
  ));
  a_block_marks :
  assert property (@(posedge clk) disable iff (!rst_n) mrec_valid && !mrec_kind |-> mrec_tiles != 0);

  // the back end releases only a buffer it renders
  a_release_rendering :
  assert property (@(posedge clk) disable iff (!rst_n || abort_q)
      be_release_valid |-> state[be_release_buffer] == BUF_RENDERING);

  // grants and hand-overs alternate between the buffers, from buffer 0
  logic next_grant;
  logic next_pass;
  int last_id[2];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_grant <= 1'b0;
      next_pass  <= 1'b0;
      last_id[0] <= -1;
      last_id[1] <= -1;
    end else if (abort_q) begin
      next_grant <= 1'b0;
      next_pass  <= 1'b0;
      last_id[0] <= -1;
      last_id[1] <= -1;
    end else begin
      if (setup_grant_valid && bin_grant_ready) begin
        a_grant_order : assert (bin_grant_buffer == next_grant);
        next_grant <= ~next_grant;
      end
      if (fe_pass_valid && fe_pass_ready) begin
        a_pass_order : assert (fe_pass_buffer == next_pass);
        next_pass <= ~next_pass;
      end
      // block records of a pass come in ascending id order
      if (mrec_valid && mrec_ready) begin
        if (mrec_kind) begin
          last_id[mrec_buffer] <= -1;
        end else begin
          a_id_ascending : assert (int'(mrec_id) >= last_id[mrec_buffer]);
          last_id[mrec_buffer] <= int'(mrec_id);
        end
      end
    end
  end

  // each buffer steps from free to binning, ready, rendering and free again; only an abort
  // frees it early, and every free is reported
  logic [3:0] states;
  assign states = {state[1], state[0]};

  logic [3:0] states_before;

  always @(posedge clk) states_before <= states;

  for (genvar b = 0; b < 2; b++) begin : g_buffer
    a_state_step :
    assert property (@(posedge clk) disable iff (!rst_n)
      !abort_q |=> states[2*b+:2] == states_before[2*b+:2] ||
          states[2*b+:2] == states_before[2*b+:2] + 2'd1);
    a_abort_frees :
    assert property (@(posedge clk) disable iff (!rst_n)
      abort_q |=> states[2*b+:2] == states_before[2*b+:2] || states[2*b+:2] == BUF_FREE);
    a_free_reported :
    assert property (@(posedge clk) disable iff (!rst_n)
      bin_free[b] |-> states[2*b+:2] == BUF_FREE && states_before[2*b+:2] != BUF_FREE);
  end

  // the free buffer in turn is granted at once, and the oldest binned pass is offered at
  // once unless a fault report is held
  a_grant_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      setup_grant_valid && bin_grant_ready |-> state[bin_grant_buffer] == BUF_FREE && !abort_q);
  a_grant_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      running && !abort_q && states[2*next_grant+:2] == BUF_FREE |-> bin_grant_ready);
  a_offer_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      fe_pass_valid |-> state[fe_pass_buffer] == BUF_READY && !abort_q);
  a_offer_progress :
  assert property (@(posedge clk) disable iff (!rst_n)
      !abort_q && states[2*next_pass+:2] == BUF_READY && !fault_held |-> fe_pass_valid);

  // a binned pass held back from the back end by a fault report still on its
  // way to the abort, the case of a pass whose last record write failed
  c_handover_held :
  cover property (@(posedge clk) disable iff (!rst_n)
      !abort_q && states[2*next_pass+:2] == BUF_READY && (fault_held || fe_fault_report) &&
      !fe_pass_valid);

  c_two_ready :
  cover property (@(posedge clk) fe_pass_valid && !fe_pass_ready && state[~fe_pass_buffer] == 2'd1);

endmodule

bind chd_bin chd_bin_checker #(
    .TILE_SIZE      (TILE_SIZE),
    .PASS_PRIMS     (PASS_PRIMS),
    .SAMPLES        (SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_bin_checker (.*);
