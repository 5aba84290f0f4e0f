module chd_blend_window_checker #(
    parameter ENTRIES = 4,
    parameter WIDTH   = 32,
    parameter WORD_W  = 8,
    parameter BLOCK_W = 5
) (
    input logic clk,
    input logic rst_n,
    input logic push_valid,
    input logic push_ready,
    input logic [BLOCK_W-1:0] push_block,
    input logic head_valid,
    input logic head_ready,
    input logic head_hold,
    input logic [WIDTH-1:0] head_data,
    input logic [WORD_W-1:0] head_word,
    input logic [(ENTRIES+1)*WORD_W-1:0] query_word,
    input logic [(1<<BLOCK_W)-1:0] busy_blocks,
    input logic empty,
    input logic [ENTRIES-1:0] entry_valid,
    input logic [ENTRIES*ENTRIES-1:0] older,
    input logic [ENTRIES-1:0] head
);

  function automatic logic [WORD_W-1:0] word_of(input int s);
    return query_word[s*WORD_W+:WORD_W];
  endfunction

  // the head is one valid entry, and one is offered whenever the window holds any
  a_head_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(head));
  a_head_offered :
  assert property (@(posedge clk) disable iff (!rst_n) !empty |-> head_valid);
  a_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_ready |-> head_valid);

  // the registered head word is the word of the head entry
  logic [WORD_W-1:0] head_entry_word;

  always_comb begin
    head_entry_word = '0;
    for (int s = 0; s < ENTRIES; s++) if (head[s]) head_entry_word |= word_of(s);
  end

  a_head_word :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid |-> head_word == head_entry_word);

  // a quad whose slices have started stays at the head until its last slice
  a_hold_valid :
  assert property (@(posedge clk) disable iff (!rst_n) head_hold |-> head_valid && !head_ready);
  a_hold_stable :
  assert property (@(posedge clk) disable iff (!rst_n) head_hold |=> head_valid && $stable(
      head
  ) && $stable(
      head_data
  ));

  // no push into a full window, and a pushed quad's block reads busy at once
  a_push_room :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready |-> !(&entry_valid));
  a_push_busy :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid |-> busy_blocks[push_block]);

  for (genvar s = 0; s < ENTRIES; s++) begin : g_entry
    for (genvar t = 0; t < ENTRIES; t++) begin : g_other
      if (s != t) begin : g_pair
        // two valid entries are ordered by age one way only
        a_age :
        assert property (@(posedge clk) disable iff (!rst_n)
          entry_valid[s] && entry_valid[t] |-> older[t*ENTRIES+s] != older[s*ENTRIES+t]);
        // the quads of one position leave in the order they came
        a_position_order :
        assert property (@(posedge clk) disable iff (!rst_n)
          head[s] && entry_valid[s] && entry_valid[t] && older[t*ENTRIES+s] |->
          word_of(
            t
        ) != word_of(
            s
        ));
      end
    end
  end

endmodule

bind chd_blend_window chd_blend_window_checker #(
    .ENTRIES(ENTRIES),
    .WIDTH  (WIDTH),
    .WORD_W (WORD_W),
    .BLOCK_W(BLOCK_W)
) u_chd_blend_window_checker (.*);
