module chd_mask_coarse (
    clk,
    rst_n,
    bin_free,
    mask_en,
    mask_we,
    mask_buffer,
    mask_row,
    mask_wdata,
    mask_rdata,
    be_coarse_req_valid,
    be_coarse_req_ready,
    be_coarse_req_buffer,
    be_coarse_req_row,
    fe_coarse_rsp_valid,
    fe_coarse_rsp_data,
    coarse_quiet
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  input wire clk;
  input wire rst_n;
  input wire [1:0] bin_free;

  input wire mask_en;
  input wire mask_we;
  input wire mask_buffer;
  input wire [BLOCK_W-1:0] mask_row;
  input wire [COARSE_ROW_W-1:0] mask_wdata;
  output wire [COARSE_ROW_W-1:0] mask_rdata;

  input wire be_coarse_req_valid;
  output wire be_coarse_req_ready;
  input wire be_coarse_req_buffer;
  input wire [BLOCK_W-1:0] be_coarse_req_row;
  output reg fe_coarse_rsp_valid;
  output reg [COARSE_ROW_W-1:0] fe_coarse_rsp_data;
  output wire coarse_quiet;

  // back-end requests
  wire be_valid;
  wire be_buffer;
  wire [BLOCK_W-1:0] be_row;
  wire be_fire;

  chd_skid #(
      .WIDTH     (1 + BLOCK_W),
      .GATE_READY(0)
  ) u_request (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (be_coarse_req_valid),
      .in_ready (be_coarse_req_ready),
      .in_data  ({be_coarse_req_buffer, be_coarse_req_row}),
      .out_valid(be_valid),
      .out_ready(be_fire),
      .out_data ({be_buffer, be_row})
  );

  // the mask side wins a buffer it addresses; in normal operation the two
  // sides never meet because each owns a different buffer
  wire [1:0] mask_select = {mask_en & mask_buffer, mask_en & ~mask_buffer};
  assign be_fire = be_valid & ~mask_select[be_buffer];
  wire [1:0] be_select = {be_fire & be_buffer, be_fire & ~be_buffer};

  reg [BLOCKS-1:0] row_valid[0:1];
  wire [COARSE_ROW_W-1:0] ram_rdata[0:1];
  reg [1:0] read_row_valid;

  genvar b;
  generate
    for (b = 0; b < 2; b = b + 1) begin : g_buffer
      wire [BLOCK_W-1:0] row = mask_select[b] ? mask_row : be_row;

      chd_ram_1p #(
          .WIDTH(COARSE_ROW_W),
          .DEPTH(COARSE_ROWS)
      ) u_ram (
          .clk  (clk),
          .en   (mask_select[b] | be_select[b]),
          .we   (mask_select[b] & mask_we),
          .addr (row),
          .wdata(mask_wdata),
          .rdata(ram_rdata[b])
      );

      // a row whose flag is clear reads as zero, so a free clears in one clock
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          row_valid[b] <= {BLOCKS{1'b0}};
          read_row_valid[b] <= 1'b0;
        end else begin
          if (bin_free[b]) begin
            row_valid[b] <= {BLOCKS{1'b0}};
          end else if (mask_select[b] && mask_we) begin
            row_valid[b][row] <= 1'b1;
          end
          if ((mask_select[b] && !mask_we) || be_select[b]) begin
            read_row_valid[b] <= row_valid[b][row];
          end
        end
      end
    end
  endgenerate

  // mask reads return in the next cycle
  reg mask_read_buffer;

  always @(posedge clk) begin
    if (mask_en && !mask_we) begin
      mask_read_buffer <= mask_buffer;
    end
  end

  assign mask_rdata = read_row_valid[mask_read_buffer] ? ram_rdata[mask_read_buffer] :
      {COARSE_ROW_W{1'b0}};

  // back-end responses are registered once more
  reg be_read;
  reg be_read_buffer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      be_read <= 1'b0;
      be_read_buffer <= 1'b0;
      fe_coarse_rsp_valid <= 1'b0;
    end else begin
      be_read <= be_fire;
      if (be_fire) begin
        be_read_buffer <= be_buffer;
      end
      fe_coarse_rsp_valid <= be_read;
    end
  end

  always @(posedge clk) begin
    if (be_read) begin
      fe_coarse_rsp_data <= read_row_valid[be_read_buffer] ? ram_rdata[be_read_buffer] :
          {COARSE_ROW_W{1'b0}};
    end
  end

  assign coarse_quiet = ~be_valid & ~be_read & ~fe_coarse_rsp_valid;

endmodule
