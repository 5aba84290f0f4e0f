// pass-buffer ownership in bin, with the coverage pipeline cut out
module pass_formal (
    input wire clk,
    input wire setup_grant_valid,
    input wire btok_valid,
    input wire btok_kind,
    input wire btok_buffer,
    input wire setup_records_done_valid,
    input wire setup_records_done_buffer,
    input wire mrec_ready,
    input wire mask_flush_done_valid,
    input wire mask_flush_done_buffer,
    input wire fe_pass_ready,
    input wire be_release_valid,
    input wire be_release_buffer,
    input wire fe_abort,
    input wire fe_fault_report,
    input wire abort_drained
);

  localparam [1:0] FREE = 2'd0;
  localparam [1:0] BINNING = 2'd1;
  localparam [1:0] READY = 2'd2;
  localparam [1:0] RENDERING = 2'd3;

  reg  started = 1'b0;
  wire rst_n = started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  wire bin_grant_ready;
  wire bin_grant_buffer;
  wire fe_pass_valid;
  wire fe_pass_buffer;
  wire [1:0] bin_free;
  wire bin_quiet;

  chd_bin #(
      .TILE_SIZE      (32),
      .PASS_PRIMS     (512),
      .SAMPLES        (4),
      .QUADS_PER_CLOCK(2)
  ) u_bin (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .setup_grant_valid        (setup_grant_valid),
      .bin_grant_ready          (bin_grant_ready),
      .bin_grant_buffer         (bin_grant_buffer),
      .btok_valid               (btok_valid),
      .btok_ready               (),
      .btok_kind                (btok_kind),
      .btok_buffer              (btok_buffer),
      .btok_id                  ('0),
      .btok_box                 ('0),
      .btok_rt_max              ('0),
      .btok_edges               ('0),
      .btok_number              ('0),
      .btok_first               (1'b0),
      .btok_last                (1'b0),
      .btok_prims               ('0),
      .btok_base                ('0),
      .btok_rt                  ('0),
      .setup_records_done_valid (setup_records_done_valid),
      .setup_records_done_buffer(setup_records_done_buffer),
      .mrec_valid               (),
      .mrec_ready               (mrec_ready),
      .mrec_kind                (),
      .mrec_buffer              (),
      .mrec_id                  (),
      .mrec_block               (),
      .mrec_tiles               (),
      .mask_flush_done_valid    (mask_flush_done_valid),
      .mask_flush_done_buffer   (mask_flush_done_buffer),
      .fe_pass_valid            (fe_pass_valid),
      .fe_pass_ready            (fe_pass_ready),
      .fe_pass_buffer           (fe_pass_buffer),
      .fe_pass_number           (),
      .fe_pass_first            (),
      .fe_pass_last             (),
      .fe_pass_prims            (),
      .fe_pass_base             (),
      .fe_pass_rt               (),
      .be_release_valid         (be_release_valid),
      .be_release_buffer        (be_release_buffer),
      .bin_free                 (bin_free),
      .bin_buffer_pass          (),
      .bin_frame_done           (),
      .fe_abort                 (fe_abort),
      .fe_fault_report          (fe_fault_report),
      .abort_drained            (abort_drained),
      .bin_quiet                (bin_quiet),
      .bin_progress             ()
  );

  // owner of each buffer, kept from the handshakes alone
  reg [1:0] owner[0:1];
  reg [1:0] mask_seen;
  reg [1:0] records_seen;
  reg grant_turn;
  reg render_turn;
  reg release_turn;
  reg fault_seen;
  reg abort_prev;
  reg quiet_prev;
  reg [1:0] freed;

  // bin takes the abort through a register, so it acts on it a clock late
  reg bin_abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_abort <= 1'b0;
    end else begin
      bin_abort <= fe_abort;
    end
  end

  wire grant = setup_grant_valid & bin_grant_ready;
  wire pass_fire = fe_pass_valid & fe_pass_ready;
  wire abort_free = bin_abort & abort_drained & ~u_bin.abort_freed;

  // environment of setup, mask, the back end and cmd
  always @(*) begin
    if (rst_n) begin
      if (mask_flush_done_valid) begin
        assume (owner[mask_flush_done_buffer] == BINNING && !mask_seen[mask_flush_done_buffer]);
      end
      if (setup_records_done_valid) begin
        assume (owner[setup_records_done_buffer] == BINNING &&
                !records_seen[setup_records_done_buffer]);
      end
      if (be_release_valid) begin
        assume (owner[be_release_buffer] == RENDERING && be_release_buffer == release_turn);
      end
      // cmd ends an abort only once bin is quiet
      if (abort_prev && !fe_abort) assume (quiet_prev);
    end
  end

  integer b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owner[0] <= FREE;
      owner[1] <= FREE;
      mask_seen <= 2'b00;
      records_seen <= 2'b00;
      grant_turn <= 1'b0;
      render_turn <= 1'b0;
      release_turn <= 1'b0;
      fault_seen <= 1'b0;
      abort_prev <= 1'b0;
      quiet_prev <= 1'b0;
      freed <= 2'b00;
    end else begin
      abort_prev <= fe_abort;
      quiet_prev <= bin_quiet;
      freed <= 2'b00;
      if (bin_abort) begin
        fault_seen <= 1'b0;
        mask_seen <= 2'b00;
        records_seen <= 2'b00;
        if (abort_free) begin
          owner[0] <= FREE;
          owner[1] <= FREE;
          grant_turn <= 1'b0;
          render_turn <= 1'b0;
          release_turn <= 1'b0;
          freed <= {owner[1] != FREE, owner[0] != FREE};
        end
      end else begin
        if (fe_fault_report) fault_seen <= 1'b1;
        if (grant) begin
          owner[bin_grant_buffer] <= BINNING;
          grant_turn <= ~grant_turn;
        end
        if (mask_flush_done_valid) mask_seen[mask_flush_done_buffer] <= 1'b1;
        if (setup_records_done_valid) records_seen[setup_records_done_buffer] <= 1'b1;
        for (b = 0; b < 2; b = b + 1) begin
          if (owner[b] == BINNING && mask_seen[b] && records_seen[b]) begin
            owner[b] <= READY;
            mask_seen[b] <= 1'b0;
            records_seen[b] <= 1'b0;
          end
        end
        if (pass_fire) begin
          owner[fe_pass_buffer] <= RENDERING;
          render_turn <= ~render_turn;
        end
        if (be_release_valid) begin
          owner[be_release_buffer] <= FREE;
          release_turn <= ~release_turn;
          freed[be_release_buffer] <= 1'b1;
        end
      end
    end
  end

  // clocks that the oldest binned pass has waited for the back end
  reg [1:0] offer_wait;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_wait <= 2'd0;
    end else if (owner[render_turn] == READY && !fe_pass_valid && !bin_abort && !fault_seen &&
                 offer_wait != 2'd3) begin
      offer_wait <= offer_wait + 2'd1;
    end else begin
      offer_wait <= 2'd0;
    end
  end

  reg offer_held;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offer_held <= 1'b0;
    end else begin
      offer_held <= fe_pass_valid & ~fe_pass_ready & ~bin_abort;
    end
  end

  reg offer_buffer;

  always @(posedge clk) begin
    offer_buffer <= fe_pass_buffer;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // the buffer states are exactly the owners
      assert (u_bin.state[0] == owner[0]);
      assert (u_bin.state[1] == owner[1]);
      assert (u_bin.next_grant == grant_turn);
      assert (u_bin.next_render == render_turn);
      if (!bin_abort) begin
        assert (u_bin.mask_done == mask_seen);
        assert (u_bin.records_done == records_seen);
        assert (u_bin.fault_held == fault_seen);
      end

      // a grant takes the free buffer in turn, a pass goes to the back end
      // once binned and in binning order, and neither moves during an abort
      if (grant) begin
        assert (!bin_abort);
        assert (owner[bin_grant_buffer] == FREE);
        assert (bin_grant_buffer == grant_turn);
      end
      if (fe_pass_valid) begin
        assert (!bin_abort);
        assert (owner[fe_pass_buffer] == READY);
        assert (fe_pass_buffer == render_turn);
      end
      if (offer_held && !bin_abort) assert (fe_pass_valid && fe_pass_buffer == offer_buffer);

      // every freed buffer is reported once, and none other
      assert (bin_free == freed);

      // progress: a free buffer in turn is granted at once, and the oldest
      // binned pass is offered within one clock unless a fault is pending
      if (setup_grant_valid && owner[grant_turn] == FREE && !bin_abort && u_bin.running) begin
        assert (bin_grant_ready);
      end
      assert (offer_wait <= 2'd1);
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (pass_fire && owner[~fe_pass_buffer] == BINNING);
      cover (abort_free && owner[0] == RENDERING && owner[1] == READY);
      cover (be_release_valid && grant && bin_grant_buffer != be_release_buffer);
    end
  end

endmodule
