module chd_order_pick (
    clk,
    rst_n,
    bits,
    take,
    found,
    index
);

  parameter WIDTH = 256;
  parameter GROUP = 16;

  localparam GROUPS = WIDTH / GROUP;
  localparam GROUP_W = $clog2(GROUPS);
  localparam OFFSET_W = $clog2(GROUP);
  localparam INDEX_W = GROUP_W + OFFSET_W;

  input wire clk;
  input wire rst_n;
  input wire [WIDTH-1:0] bits;
  input wire take;
  output wire found;
  output wire [INDEX_W-1:0] index;

  // stage a: first set bit of every group
  reg [GROUPS-1:0] group_any;
  reg [GROUPS*OFFSET_W-1:0] group_first;
  reg [GROUPS*OFFSET_W-1:0] first;
  reg [GROUPS-1:0] any;
  integer g;
  integer b;

  always @(*) begin
    first = {(GROUPS * OFFSET_W) {1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      any[g] = |bits[g*GROUP+:GROUP];
      for (b = GROUP - 1; b >= 0; b = b - 1) begin
        if (bits[g*GROUP+b]) first[g*OFFSET_W+:OFFSET_W] = b[OFFSET_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_any   <= {GROUPS{1'b0}};
      group_first <= {(GROUPS * OFFSET_W) {1'b0}};
    end else begin
      group_any   <= any;
      group_first <= first;
    end
  end

  // stage b: round robin over the groups. the group taken in the cycle before
  // is skipped because its stage a entry does not show that take yet
  reg [GROUP_W-1:0] last_group;
  reg last_taken;
  reg [GROUPS-1:0] candidates;
  reg [GROUPS-1:0] upper;
  reg [GROUP_W-1:0] chosen;
  reg upper_found;
  reg any_found;
  integer h;

  always @(*) begin
    candidates = group_any;
    if (last_taken) candidates[last_group] = 1'b0;
    for (h = 0; h < GROUPS; h = h + 1) begin
      upper[h] = candidates[h] & (h > last_group);
    end
    chosen = {GROUP_W{1'b0}};
    upper_found = 1'b0;
    any_found = 1'b0;
    for (h = GROUPS - 1; h >= 0; h = h - 1) begin
      if (candidates[h]) begin
        any_found = 1'b1;
        if (!upper_found) chosen = h[GROUP_W-1:0];
      end
      if (upper[h]) begin
        upper_found = 1'b1;
        chosen = h[GROUP_W-1:0];
      end
    end
  end

  assign found = any_found;
  assign index = {chosen, group_first[chosen*OFFSET_W+:OFFSET_W]};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_group <= {GROUP_W{1'b0}};
      last_taken <= 1'b0;
    end else begin
      last_taken <= take & found;
      if (take && found) last_group <= chosen;
    end
  end

endmodule
