module chd_wb_chunks (
    clk,
    rst_n,
    restart,
    take_valid,
    take_pair,
    take_credit,
    reserve_chunks,
    chunk_release,
    chunk_release_count,
    single_chunk,
    single_any,
    pair_chunk,
    pair_any,
    chunk_credit
);

  localparam CHUNKS = 32;
  localparam CHUNK_W = 5;
  localparam [CHUNKS-1:0] ONE_CHUNK = 1;
  localparam [CHUNKS-1:0] TWO_CHUNKS = 3;
  localparam [6:0] ALL_CREDIT = CHUNKS;

  input wire clk;
  input wire rst_n;
  input wire restart;

  // a chunk or an aligned pair taken, with or without its credit
  input wire take_valid;
  input wire take_pair;
  input wire take_credit;
  input wire [4:0] reserve_chunks;
  input wire [CHUNKS-1:0] chunk_release;
  input wire [2:0] chunk_release_count;

  // lowest free chunk and lowest free pair
  output reg [CHUNK_W-1:0] single_chunk;
  output reg single_any;
  output reg [CHUNK_W-1:0] pair_chunk;
  output reg pair_any;
  output wire [5:0] chunk_credit;

  reg [CHUNKS-1:0] chunk_free;

  // The sequencer takes a sample row's credit against this register alone,
  // while a block row's reservation may still be on its way from wb_blocks,
  // so the credit can fall below zero by one row's cost. It is kept signed
  // and shown as zero until releases bring it back, which holds both off.
  reg [6:0] credit;

  assign chunk_credit = credit[6] ? 6'd0 : credit[5:0];

  always @(*) begin : chunk_pick
    integer i;
    single_chunk = {CHUNK_W{1'b0}};
    pair_chunk = {CHUNK_W{1'b0}};
    single_any = 1'b0;
    pair_any = 1'b0;
    for (i = CHUNKS - 1; i >= 0; i = i - 1) begin
      if (chunk_free[i]) begin
        single_chunk = i[CHUNK_W-1:0];
        single_any   = 1'b1;
      end
    end
    for (i = CHUNKS - 2; i >= 0; i = i - 2) begin
      if (chunk_free[i] && chunk_free[i+1]) begin
        pair_chunk = i[CHUNK_W-1:0];
        pair_any   = 1'b1;
      end
    end
  end

  wire [CHUNKS-1:0] chunk_taken = ~take_valid ? {CHUNKS{1'b0}} :
      take_pair ? (TWO_CHUNKS << pair_chunk) : (ONE_CHUNK << single_chunk);

  // The reservation comes from wb_blocks' register, early in the clock, and
  // the take arrives late, behind the sequencer's choice. The credit less
  // the reservation is therefore formed for each size of take, and the take
  // chooses the result.
  wire [6:0] released = credit + {4'd0, chunk_release_count};
  wire [6:0] released_one = released - 7'd1;
  wire [6:0] released_two = released - 7'd2;
  wire [6:0] left_none = released - {2'd0, reserve_chunks};
  wire [6:0] left_one = released_one - {2'd0, reserve_chunks};
  wire [6:0] left_two = released_two - {2'd0, reserve_chunks};
  wire credit_take = take_valid & take_credit;
  wire [6:0] credit_next = ~credit_take ? left_none : take_pair ? left_two : left_one;

  // chunks that a tile cut short by an abort still holds return at its end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_free <= {CHUNKS{1'b1}};
      credit     <= ALL_CREDIT;
    end else if (restart) begin
      chunk_free <= {CHUNKS{1'b1}};
      credit     <= ALL_CREDIT;
    end else begin
      chunk_free <= (chunk_free & ~chunk_taken) | chunk_release;
      credit <= credit_next;
    end
  end

endmodule
