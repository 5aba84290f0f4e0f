module chd_wb_passes (
    clk,
    rst_n,
    fe_abort,
    restart,
    tile_take,
    take_buffer,
    take_final,
    take_fence,
    tile_complete,
    complete_buffer,
    store_busy,
    gen,
    be_release_valid,
    be_release_buffer
);

  localparam LIVE_W = 8;

  input wire clk;
  input wire rst_n;
  input wire fe_abort;
  input wire restart;

  // tiles taken and completed
  input wire tile_take;
  input wire take_buffer;
  input wire take_final;
  output wire take_fence;
  input wire tile_complete;
  input wire complete_buffer;
  input wire [1:0] store_busy;

  // pass buffers: open from the first tile to the release, gen toggles at
  // each release, and a later pass loads once its predecessor is released
  output reg [1:0] gen;
  output wire be_release_valid;
  output reg be_release_buffer;

  reg [1:0] open;
  reg [1:0] final_seen;
  reg [LIVE_W-1:0] live_tiles[0:1];

  // the value of the other buffer's gen that a new tile waits for before it
  // loads, which is the next one while that buffer is still open
  assign take_fence = gen[~take_buffer] ^ open[~take_buffer];

  // passes release in order, so a pass that finishes early waits for its
  // predecessor and frames complete in order
  reg [1:0] release_go;
  reg release_next;
  reg release_sent;

  always @(*) begin : release_select
    integer i;
    for (i = 0; i < 2; i = i + 1) begin
      release_go[i] = final_seen[i] & (live_tiles[i] == 0) & ~store_busy[i] & ~fe_abort &
          ~release_sent & (release_next == i[0]);
    end
  end

  always @(posedge clk or negedge rst_n) begin : buffer_track
    integer i;
    if (!rst_n) begin
      open              <= 2'b00;
      gen               <= 2'b00;
      final_seen        <= 2'b00;
      live_tiles[0]     <= {LIVE_W{1'b0}};
      live_tiles[1]     <= {LIVE_W{1'b0}};
      release_sent      <= 1'b0;
      be_release_buffer <= 1'b0;
      release_next      <= 1'b0;
    end else if (restart) begin
      release_next  <= 1'b0;
      open          <= 2'b00;
      gen           <= 2'b00;
      final_seen    <= 2'b00;
      live_tiles[0] <= {LIVE_W{1'b0}};
      live_tiles[1] <= {LIVE_W{1'b0}};
      release_sent  <= 1'b0;
    end else begin
      release_sent      <= |release_go;
      be_release_buffer <= release_next;
      if (|release_go) begin
        release_next <= ~release_next;
      end
      for (i = 0; i < 2; i = i + 1) begin
        live_tiles[i] <= live_tiles[i] +
            ((tile_take && take_buffer == i[0]) ? 8'd1 : 8'd0) -
            ((tile_complete && complete_buffer == i[0]) ? 8'd1 : 8'd0);
        if (tile_take && take_buffer == i[0]) begin
          open[i] <= 1'b1;
          if (take_final) begin
            final_seen[i] <= 1'b1;
          end
        end
        if (release_go[i] && release_next == i[0]) begin
          open[i] <= 1'b0;
          gen[i] <= ~gen[i];
          final_seen[i] <= 1'b0;
        end
      end
    end
  end

  // an abort that starts as a release goes out frees both buffers anyway, so
  // the release is withheld and never reaches the front end inside an abort
  assign be_release_valid = release_sent & ~fe_abort;

endmodule
