// ordered retire of the order unit's per-position lists, at four tags and two positions
module order_formal (
    input wire clk
);

  localparam TAG_BITS = 2;
  localparam POS_BITS = 1;
  localparam TAG_COUNT = 1 << TAG_BITS;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // free environment: any issue the allocator allows, any response, any tag
  (* anyseq *) wire issue_request;
  (* anyseq *) wire [POS_BITS-1:0] issue_pos;
  (* anyseq *) wire rsp_valid;
  (* anyseq *) wire [TAG_BITS-1:0] rsp_tag;
  (* anyseq *) wire time_limit;
  (* anyseq *) wire retire_enable;

  wire alloc_valid;
  wire [TAG_BITS-1:0] alloc_tag;
  wire issue_valid = issue_request & alloc_valid;
  wire rsp_s1_valid;
  wire [TAG_BITS-1:0] rsp_s1_tag;
  wire rsp_s1_accept;
  wire rsp_s1_timeout;
  wire retire_valid;
  wire [TAG_BITS-1:0] retire_tag;
  wire retire_s1_valid;
  wire retire_s1_nocover;
  wire [TAG_BITS-1:0] retire_s1_tag;
  wire drained;

  chd_order_list #(
      .TILE_SIZE(32),
      .PASS_PRIMS(2048),
      .SAMPLES(4),
      .QUADS_PER_CLOCK(2),
      .TAG_BITS(TAG_BITS),
      .POS_BITS(POS_BITS)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc_valid),
      .alloc_tag(alloc_tag),
      .issue_valid(issue_valid),
      .issue_pos(issue_pos),
      .rsp_valid(rsp_valid),
      .rsp_tag(rsp_tag),
      .time_limit(time_limit),
      .rsp_s1_valid(rsp_s1_valid),
      .rsp_s1_tag(rsp_s1_tag),
      .rsp_s1_accept(rsp_s1_accept),
      .rsp_s1_timeout(rsp_s1_timeout),
      .retire_enable(retire_enable),
      .retire_valid(retire_valid),
      .retire_tag(retire_tag),
      .retire_s1_valid(retire_s1_valid),
      .retire_s1_nocover(retire_s1_nocover),
      .retire_s1_tag(retire_s1_tag),
      .drained(drained)
  );

  // shadow of the issue order: older[b][a] when a was issued before b at b's position
  reg [TAG_COUNT-1:0] live;
  reg [TAG_COUNT-1:0] answered;
  reg [POS_BITS-1:0] position[0:TAG_COUNT-1];
  reg [TAG_COUNT-1:0] older[0:TAG_COUNT-1];
  integer a;
  integer b;

  always @(posedge clk) begin
    if (!rst_n) begin
      live <= {TAG_COUNT{1'b0}};
      answered <= {TAG_COUNT{1'b0}};
    end else begin
      for (b = 0; b < TAG_COUNT; b = b + 1) begin
        if (retire_valid && retire_tag == b) begin
          live[b] <= 1'b0;
          answered[b] <= 1'b0;
        end
        for (a = 0; a < TAG_COUNT; a = a + 1) begin
          if (retire_valid && retire_tag == a) older[b][a] <= 1'b0;
        end
      end
      if (rsp_s1_valid && rsp_s1_accept && live[rsp_s1_tag]) answered[rsp_s1_tag] <= 1'b1;
      if (issue_valid) begin
        live[alloc_tag] <= 1'b1;
        answered[alloc_tag] <= 1'b0;
        position[alloc_tag] <= issue_pos;
        for (a = 0; a < TAG_COUNT; a = a + 1) begin
          older[alloc_tag][a] <= live[a] && position[a] == issue_pos &&
              !(retire_valid && retire_tag == a);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      // a new tag is never one still in a list
      if (issue_valid) assert (!live[alloc_tag]);

      // a quad leaves only once answered, and never ahead of an older quad at its position
      if (retire_valid) begin
        assert (live[retire_tag]);
        assert (answered[retire_tag]);
        assert (older[retire_tag] == {TAG_COUNT{1'b0}});
      end

      // reached within the depth: an older quad leaves after a younger one at its
      // position was answered, and an issue links onto a quad leaving in that clock
      if (retire_valid) cover (younger_answered(retire_tag));
      if (retire_valid && issue_valid) cover (live_at(issue_pos) == (1 << retire_tag));
    end
  end

  function younger_answered;
    input [TAG_BITS-1:0] tag;
    integer c;
    begin
      younger_answered = 1'b0;
      for (c = 0; c < TAG_COUNT; c = c + 1) begin
        if (live[c] && older[c][tag] && answered[c]) younger_answered = 1'b1;
      end
    end
  endfunction

  function [TAG_COUNT-1:0] live_at;
    input [POS_BITS-1:0] pos;
    integer c;
    begin
      for (c = 0; c < TAG_COUNT; c = c + 1) live_at[c] = live[c] && position[c] == pos;
    end
  endfunction

endmodule
