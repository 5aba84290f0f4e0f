module chd_blend_window (
    clk,
    rst_n,
    push_valid,
    push_ready,
    push_word,
    push_block,
    push_read,
    push_data,
    head_valid,
    head_ready,
    head_hold,
    head_data,
    head_word,
    query_word,
    query_busy,
    busy_blocks,
    empty
);

  parameter ENTRIES = 4;
  parameter WIDTH = 32;
  parameter WORD_W = 8;
  parameter BLOCK_W = 5;

  localparam BLOCKS = 1 << BLOCK_W;
  localparam QUERIES = ENTRIES + 1;

  input wire clk;
  input wire rst_n;

  // quads in lane order
  input wire push_valid;
  output wire push_ready;
  input wire [WORD_W-1:0] push_word;
  input wire [BLOCK_W-1:0] push_block;
  input wire push_read;
  input wire [WIDTH-1:0] push_data;

  // the quad offered to the bank
  output wire head_valid;
  input wire head_ready;
  input wire head_hold;
  output reg [WIDTH-1:0] head_data;
  output reg [WORD_W-1:0] head_word;

  // words of the entries and the input, and whether the bank's pipeline
  // holds them in the next clock
  output reg [QUERIES*WORD_W-1:0] query_word;
  input wire [QUERIES-1:0] query_busy;

  output reg [BLOCKS-1:0] busy_blocks;
  output wire empty;

  reg [ENTRIES-1:0] entry_valid;
  reg [ENTRIES-1:0] entry_read;
  reg [WORD_W-1:0] entry_word[0:ENTRIES-1];
  reg [BLOCK_W-1:0] entry_block[0:ENTRIES-1];
  reg [WIDTH-1:0] entry_data[0:ENTRIES-1];

  // older[t*ENTRIES+s] is set when entry t was pushed before entry s
  reg [ENTRIES*ENTRIES-1:0] older;
  reg [ENTRIES-1:0] head;

  // push into the lowest free entry
  reg [ENTRIES-1:0] free;

  always @(*) begin : free_pick
    integer i;
    free = {ENTRIES{1'b0}};
    for (i = ENTRIES - 1; i >= 0; i = i - 1) begin
      if (!entry_valid[i]) begin
        free = {ENTRIES{1'b0}};
        free[i] = 1'b1;
      end
    end
  end

  assign push_ready = ~&entry_valid;
  wire push = push_valid & push_ready;
  wire [ENTRIES-1:0] push_entry = push ? free : {ENTRIES{1'b0}};
  wire [ENTRIES-1:0] pop_entry = (head_valid & head_ready) ? head : {ENTRIES{1'b0}};

  assign head_valid = |(head & entry_valid);
  assign empty = ~|entry_valid;

  always @(*) begin : head_mux
    integer s;
    head_data = {WIDTH{1'b0}};
    for (s = 0; s < ENTRIES; s = s + 1) begin
      if (head[s]) head_data = head_data | entry_data[s];
    end
  end

  // entries of the next clock, their age and their words
  reg [ENTRIES-1:0] next_valid;
  reg [ENTRIES-1:0] next_read;
  reg [ENTRIES-1:0] next_busy;
  reg [ENTRIES*ENTRIES-1:0] next_older;
  reg [WORD_W-1:0] next_word[0:ENTRIES-1];
  reg [WORD_W-1:0] next_head_word;

  always @(*) begin : next_entries
    integer s;
    integer t;
    next_valid = (entry_valid & ~pop_entry) | push_entry;
    next_read  = push ? ((entry_read & ~free) | (free & {ENTRIES{push_read}})) : entry_read;
    next_older = older;
    for (s = 0; s < ENTRIES; s = s + 1) begin
      query_word[s*WORD_W+:WORD_W] = entry_word[s];
      next_word[s] = push_entry[s] ? push_word : entry_word[s];
      next_busy[s] = push_entry[s] ? query_busy[ENTRIES] : query_busy[s];
      for (t = 0; t < ENTRIES; t = t + 1) begin
        if (push_entry[s]) begin
          next_older[t*ENTRIES+s] = (t != s);
          next_older[s*ENTRIES+t] = 1'b0;
        end
      end
    end
    query_word[ENTRIES*WORD_W+:WORD_W] = push_word;
  end

  // An entry may go to the bank only when no older entry holds its word, so
  // the quads of one position keep their order. Among those, the oldest whose
  // word has left the pipeline goes first, because the bank stalls the read
  // of a blended quad until every write of its word is done.
  reg [ENTRIES-1:0] next_eligible;
  reg [ENTRIES-1:0] next_clear;
  reg [ENTRIES-1:0] pick_clear;
  reg [ENTRIES-1:0] pick_any;

  always @(*) begin : pick
    integer s;
    integer t;
    for (s = 0; s < ENTRIES; s = s + 1) begin
      next_eligible[s] = next_valid[s];
      for (t = 0; t < ENTRIES; t = t + 1) begin
        if (next_valid[t] && next_older[t*ENTRIES+s] && next_word[t] == next_word[s]) begin
          next_eligible[s] = 1'b0;
        end
      end
    end
    next_clear = next_eligible & ~(next_read & next_busy);
    pick_clear = next_clear;
    pick_any   = next_eligible;
    for (s = 0; s < ENTRIES; s = s + 1) begin
      for (t = 0; t < ENTRIES; t = t + 1) begin
        if (next_older[t*ENTRIES+s]) begin
          if (next_clear[t]) pick_clear[s] = 1'b0;
          if (next_eligible[t]) pick_any[s] = 1'b0;
        end
      end
    end
  end

  // the head stays while the bank works through its slices
  wire [ENTRIES-1:0] next_head = head_hold ? head : (|pick_clear) ? pick_clear : pick_any;

  // Register the head's word as the head is chosen, so that the read address
  // of the bank's tile RAM macros starts at a flip-flop and not behind the
  // head multiplexer.
  always @(*) begin : head_word_mux
    integer s;
    next_head_word = {WORD_W{1'b0}};
    for (s = 0; s < ENTRIES; s = s + 1) begin
      if (next_head[s]) next_head_word = next_head_word | next_word[s];
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_valid <= {ENTRIES{1'b0}};
      entry_read  <= {ENTRIES{1'b0}};
      older       <= {ENTRIES * ENTRIES{1'b0}};
      head        <= {ENTRIES{1'b0}};
      head_word   <= {WORD_W{1'b0}};
    end else begin
      entry_valid <= next_valid;
      entry_read  <= next_read;
      older       <= next_older;
      head        <= next_head;
      head_word   <= next_head_word;
    end
  end

  always @(posedge clk) begin : entry_write
    integer s;
    for (s = 0; s < ENTRIES; s = s + 1) begin
      if (push_entry[s]) begin
        entry_word[s]  <= push_word;
        entry_block[s] <= push_block;
        entry_data[s]  <= push_data;
      end
    end
  end

  // blocks with a quad in the window or at its input
  always @(*) begin : window_blocks
    integer s;
    busy_blocks = {BLOCKS{1'b0}};
    for (s = 0; s < ENTRIES; s = s + 1) begin
      if (entry_valid[s]) busy_blocks[entry_block[s]] = 1'b1;
    end
    if (push_valid) busy_blocks[push_block] = 1'b1;
  end

endmodule
