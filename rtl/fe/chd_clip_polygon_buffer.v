module chd_clip_polygon_buffer (
    clk,
    rst_n,
    flush,
    corner_write,
    corner_index,
    corner_vertices,
    edge_issue,
    issue_copy,
    copy_second,
    copy_slot,
    edge_done,
    edge_done_upper,
    edge_done_slot,
    edge_result,
    source_bank,
    port_a_slot,
    port_b_slot,
    port_c_slot,
    port_a_data,
    port_b_data,
    port_c_data
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;
  parameter SLOT_W = 4;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam CORNER_W = 4 * FP32_W;
  localparam ENTRY_INDEX_W = 1 + SLOT_W;
  localparam ENTRIES = 1 << ENTRY_INDEX_W;
  localparam ENTRY_W = 6 * FP32_W;
  localparam HALF_W = 3 * FP32_W;
  localparam [FP32_W-1:0] FP_WEIGHT_ONE = 32'h3F800000;
  localparam SIGN = FP32_W - 1;

  input wire clk;
  input wire rst_n;
  input wire flush;
  input wire corner_write;
  input wire [1:0] corner_index;
  input wire [3*CORNER_W-1:0] corner_vertices;
  input wire edge_issue;
  input wire issue_copy;
  input wire copy_second;
  input wire [SLOT_W-1:0] copy_slot;
  input wire edge_done;
  input wire edge_done_upper;
  input wire [SLOT_W-1:0] edge_done_slot;
  input wire [HALF_W-1:0] edge_result;
  input wire source_bank;
  input wire [SLOT_W-1:0] port_a_slot;
  input wire [SLOT_W-1:0] port_b_slot;
  input wire [SLOT_W-1:0] port_c_slot;
  output wire [ENTRY_W-1:0] port_a_data;
  output wire [ENTRY_W-1:0] port_b_data;
  output wire [ENTRY_W-1:0] port_c_data;

  function [FP32_W-1:0] flushed;
    input [FP32_W-1:0] value;
    begin
      flushed = (value[30:23] == 8'd0) ? {value[SIGN], {(FP32_W - 1) {1'b0}}} : value;
    end
  endfunction

  // corner entries with x, y, z, w and two weights
  wire [ENTRY_W-1:0] corner_entry[0:2];
  genvar k;

  generate
    for (k = 0; k < 3; k = k + 1) begin : gen_corner
      wire [CORNER_W-1:0] corner = corner_vertices[k*CORNER_W+:CORNER_W];
      assign corner_entry[k] = {
        (k == 2) ? FP_WEIGHT_ONE : {FP32_W{1'b0}},
        (k == 1) ? FP_WEIGHT_ONE : {FP32_W{1'b0}},
        flushed(corner[3*FP32_W+:FP32_W]),
        flushed(corner[2*FP32_W+:FP32_W]),
        flushed(corner[FP32_W+:FP32_W]),
        flushed(corner[0+:FP32_W])
      };
    end
  endgenerate

  // A corner is written a clock after it arrives, so the write enable and
  // address of every macro of the three copies come from registers and not
  // from the unit inputs. The distances read the corners four clocks later.
  reg corner_pending;
  reg [1:0] corner_pending_index;
  reg [ENTRY_W-1:0] corner_pending_entry;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corner_pending <= 1'b0;
    end else begin
      corner_pending <= corner_write;
    end
  end

  always @(posedge clk) begin
    if (corner_write) begin
      corner_pending_index <= corner_index;
      corner_pending_entry <= (corner_index == 2'd0) ? corner_entry[0] :
          (corner_index == 2'd1) ? corner_entry[1] : corner_entry[2];
    end
  end

  // copies of inside vertices, a clock after their edge issue
  reg copy_pending;
  reg copy_pending_second;
  reg [SLOT_W-1:0] copy_pending_slot;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      copy_pending <= 1'b0;
    end else begin
      copy_pending <= ~flush & edge_issue & issue_copy;
    end
  end

  always @(posedge clk) begin
    if (edge_issue) begin
      copy_pending_second <= copy_second;
      copy_pending_slot   <= copy_slot;
    end
  end

  // An intersection is written whole with its second half, because a lane
  // mask would fan out to every bit of the three copies.
  reg [HALF_W-1:0] lower_result;

  always @(posedge clk) begin
    if (edge_done && !edge_done_upper) begin
      lower_result <= edge_result;
    end
  end

  wire edge_write = edge_done & edge_done_upper;
  wire [ENTRY_W-1:0] copy_entry = copy_pending_second ? port_b_data : port_a_data;

  // one write a clock into every copy
  wire write_enable = corner_pending | copy_pending | edge_write;
  wire [ENTRY_INDEX_W-1:0] write_address = corner_pending ? {3'd0, corner_pending_index} :
      copy_pending ? {~source_bank, copy_pending_slot} : {~source_bank, edge_done_slot};
  wire [ENTRY_W-1:0] write_data = corner_pending ? corner_pending_entry :
      copy_pending ? copy_entry : {edge_result, lower_result};

  chd_ram_1r1w #(
      .WIDTH     (ENTRY_W),
      .DEPTH     (ENTRIES),
      .LANE_WIDTH(ENTRY_W)
  ) port_a (
      .clk    (clk),
      .wr_en  (write_enable),
      .wr_addr(write_address),
      .wr_data(write_data),
      .wr_mask(1'b1),
      .rd_en  (1'b1),
      .rd_addr({source_bank, port_a_slot}),
      .rd_data(port_a_data)
  );

  chd_ram_1r1w #(
      .WIDTH     (ENTRY_W),
      .DEPTH     (ENTRIES),
      .LANE_WIDTH(ENTRY_W)
  ) port_b (
      .clk    (clk),
      .wr_en  (write_enable),
      .wr_addr(write_address),
      .wr_data(write_data),
      .wr_mask(1'b1),
      .rd_en  (1'b1),
      .rd_addr({source_bank, port_b_slot}),
      .rd_data(port_b_data)
  );

  chd_ram_1r1w #(
      .WIDTH     (ENTRY_W),
      .DEPTH     (ENTRIES),
      .LANE_WIDTH(ENTRY_W)
  ) port_c (
      .clk    (clk),
      .wr_en  (write_enable),
      .wr_addr(write_address),
      .wr_data(write_data),
      .wr_mask(1'b1),
      .rd_en  (1'b1),
      .rd_addr({source_bank, port_c_slot}),
      .rd_data(port_c_data)
  );

endmodule
