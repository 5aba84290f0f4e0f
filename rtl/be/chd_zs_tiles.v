module chd_zs_tiles (
    clk,
    rst_n,
    p_in_valid,
    p_in_test,
    p_in_set,
    p_in_bank,
    p_in_addr,
    p_wr_valid,
    p_wr_set,
    p_wr_bank,
    p_wr_addr,
    p_wr_data,
    p_wr_mask,
    ram_rd_data,
    clear_flag,
    block_clear_value,
    wb_zs_rd_valid,
    zs_wb_rd_ready,
    wb_zs_rd_set,
    wb_zs_rd_quad_x,
    wb_zs_rd_quad_y,
    zs_wb_rd_valid,
    zs_wb_rd_data,
    wb_zs_wr_valid,
    zs_wb_wr_ready,
    wb_zs_wr_set,
    wb_zs_wr_quad_x,
    wb_zs_wr_quad_y,
    wb_zs_wr_data,
    wb_zs_wr_mask,
    zs_wb_wr_done,
    wb_idle
);

  parameter TILE_SIZE = 32;
  parameter PASS_PRIMS = 2048;
  parameter SAMPLES = 4;
  parameter QUADS_PER_CLOCK = 2;

  /* verilator lint_off UNUSEDPARAM */
  `include "chd_params.vh"
  `include "chd_defs.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam ZS_SAMPLE_W = DEPTH_W + STENCIL_W;
  localparam ZS_QUAD_W = QUAD_SAMPLES * ZS_SAMPLE_W;
  localparam ZS_ADDR_W = 2 * QUAD_COORD_W - 1;
  localparam RAM_WORDS = TILE_QUADS / 2;
  localparam BANKS = 2;
  localparam RAMS = 2 * BANKS;
  localparam POSITIONS = 2 * TILE_QUADS;
  localparam SET_BLOCKS = 2 * PIXEL_BLOCKS;
  localparam PIPES = 2 * LANES;
  localparam WB_RD_W = 1 + 2 * QUAD_COORD_W;
  localparam WB_WR_W = WB_RD_W + ZS_QUAD_W + QUAD_SAMPLES;

  input wire clk;
  input wire rst_n;

  // stage 0 reads and stage 2 writes of the test pipelines
  input wire [PIPES-1:0] p_in_valid;
  input wire [PIPES-1:0] p_in_test;
  input wire [PIPES-1:0] p_in_set;
  input wire [PIPES-1:0] p_in_bank;
  input wire [PIPES*ZS_ADDR_W-1:0] p_in_addr;
  input wire [PIPES-1:0] p_wr_valid;
  input wire [PIPES-1:0] p_wr_set;
  input wire [PIPES-1:0] p_wr_bank;
  input wire [PIPES*ZS_ADDR_W-1:0] p_wr_addr;
  input wire [PIPES*ZS_QUAD_W-1:0] p_wr_data;
  input wire [PIPES*QUAD_SAMPLES-1:0] p_wr_mask;
  output wire [RAMS*ZS_QUAD_W-1:0] ram_rd_data;

  // cleared quads read as their block's clear value
  input wire [POSITIONS-1:0] clear_flag;
  input wire [SET_BLOCKS*ZS_SAMPLE_W-1:0] block_clear_value;

  // tile store reads and load writes, one port per bank
  input wire [BANKS-1:0] wb_zs_rd_valid;
  output wire [BANKS-1:0] zs_wb_rd_ready;
  input wire [BANKS-1:0] wb_zs_rd_set;
  input wire [BANKS*QUAD_COORD_W-1:0] wb_zs_rd_quad_x;
  input wire [BANKS*QUAD_COORD_W-1:0] wb_zs_rd_quad_y;
  output reg [BANKS-1:0] zs_wb_rd_valid;
  output reg [BANKS*ZS_QUAD_W-1:0] zs_wb_rd_data;
  input wire [BANKS-1:0] wb_zs_wr_valid;
  output wire [BANKS-1:0] zs_wb_wr_ready;
  input wire [BANKS-1:0] wb_zs_wr_set;
  input wire [BANKS*QUAD_COORD_W-1:0] wb_zs_wr_quad_x;
  input wire [BANKS*QUAD_COORD_W-1:0] wb_zs_wr_quad_y;
  input wire [BANKS*ZS_QUAD_W-1:0] wb_zs_wr_data;
  input wire [BANKS*QUAD_SAMPLES-1:0] wb_zs_wr_mask;
  output reg [BANKS-1:0] zs_wb_wr_done;
  output wire wb_idle;

  genvar r;
  integer k;

  // blocks and ram words take only some of the coordinate bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [PIXEL_BLOCK_W-1:0] block_of;
    input [QUAD_COORD_W-1:0] quad_x;
    input [QUAD_COORD_W-1:0] quad_y;
    begin
      block_of = {quad_y[QUAD_COORD_W-1:2], quad_x[QUAD_COORD_W-1:2]};
    end
  endfunction

  function automatic [ZS_ADDR_W-1:0] ram_addr;
    input [QUAD_COORD_W-1:0] quad_x;
    input [QUAD_COORD_W-1:0] quad_y;
    begin
      ram_addr = {quad_y, quad_x[QUAD_COORD_W-1:1]};
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // wb request skids
  wire [BANKS-1:0] wr_s0_valid;
  wire [BANKS-1:0] wr_s0_ready;
  wire [BANKS-1:0] wr_s0_set;
  wire [BANKS*QUAD_COORD_W-1:0] wr_s0_x;
  wire [BANKS*QUAD_COORD_W-1:0] wr_s0_y;
  wire [BANKS*ZS_QUAD_W-1:0] wr_s0_data;
  wire [BANKS*QUAD_SAMPLES-1:0] wr_s0_mask;
  wire [BANKS-1:0] rd_s0_valid;
  wire [BANKS-1:0] rd_s0_ready;
  wire [BANKS-1:0] rd_s0_set;
  wire [BANKS*QUAD_COORD_W-1:0] rd_s0_x;
  wire [BANKS*QUAD_COORD_W-1:0] rd_s0_y;

  generate
    for (r = 0; r < BANKS; r = r + 1) begin : g_wb_skid
      chd_skid #(
          .WIDTH(WB_RD_W)
      ) u_rd_skid (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(wb_zs_rd_valid[r]),
          .in_ready(zs_wb_rd_ready[r]),
          .in_data({
            wb_zs_rd_set[r],
            wb_zs_rd_quad_x[r*QUAD_COORD_W+:QUAD_COORD_W],
            wb_zs_rd_quad_y[r*QUAD_COORD_W+:QUAD_COORD_W]
          }),
          .out_valid(rd_s0_valid[r]),
          .out_ready(rd_s0_ready[r]),
          .out_data({
            rd_s0_set[r],
            rd_s0_x[r*QUAD_COORD_W+:QUAD_COORD_W],
            rd_s0_y[r*QUAD_COORD_W+:QUAD_COORD_W]
          })
      );

      chd_skid #(
          .WIDTH(WB_WR_W)
      ) u_wr_skid (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(wb_zs_wr_valid[r]),
          .in_ready(zs_wb_wr_ready[r]),
          .in_data({
            wb_zs_wr_set[r],
            wb_zs_wr_quad_x[r*QUAD_COORD_W+:QUAD_COORD_W],
            wb_zs_wr_quad_y[r*QUAD_COORD_W+:QUAD_COORD_W],
            wb_zs_wr_data[r*ZS_QUAD_W+:ZS_QUAD_W],
            wb_zs_wr_mask[r*QUAD_SAMPLES+:QUAD_SAMPLES]
          }),
          .out_valid(wr_s0_valid[r]),
          .out_ready(wr_s0_ready[r]),
          .out_data({
            wr_s0_set[r],
            wr_s0_x[r*QUAD_COORD_W+:QUAD_COORD_W],
            wr_s0_y[r*QUAD_COORD_W+:QUAD_COORD_W],
            wr_s0_data[r*ZS_QUAD_W+:ZS_QUAD_W],
            wr_s0_mask[r*QUAD_SAMPLES+:QUAD_SAMPLES]
          })
      );
    end
  endgenerate

  // a port of a buffer left free by the test pipelines goes to wb
  reg [BANKS-1:0] wb_rd_grant;
  reg [BANKS-1:0] wb_wr_grant;
  reg [ RAMS-1:0] ram_wr_busy;
  reg [ RAMS-1:0] ram_rd_busy;

  always @(*) begin
    ram_wr_busy = {RAMS{1'b0}};
    for (k = 0; k < PIPES; k = k + 1) begin
      if (p_wr_valid[k]) ram_wr_busy[{p_wr_set[k], p_wr_bank[k]}] = 1'b1;
    end
    ram_rd_busy = {RAMS{1'b0}};
    for (k = 0; k < PIPES; k = k + 1) begin
      if (p_in_valid[k] && p_in_test[k]) ram_rd_busy[{p_in_set[k], p_in_bank[k]}] = 1'b1;
    end
    for (k = 0; k < BANKS; k = k + 1) begin
      wb_rd_grant[k] = rd_s0_valid[k] & ~ram_rd_busy[{rd_s0_set[k], k[0]}];
      wb_wr_grant[k] = wr_s0_valid[k] & ~ram_wr_busy[{wr_s0_set[k], k[0]}];
    end
  end

  assign rd_s0_ready = wb_rd_grant;
  assign wr_s0_ready = wb_wr_grant;

  // load writes in the ram, one pulse each in the clock after
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      zs_wb_wr_done <= {BANKS{1'b0}};
    end else begin
      zs_wb_wr_done <= wb_wr_grant;
    end
  end

  generate
    for (r = 0; r < RAMS; r = r + 1) begin : g_ram
      localparam [1:0] INDEX = r;
      localparam BANK = r % BANKS;

      reg rd_en;
      reg [ZS_ADDR_W-1:0] rd_addr;
      reg wr_en;
      reg [ZS_ADDR_W-1:0] wr_addr;
      reg [ZS_QUAD_W-1:0] wr_data;
      reg [QUAD_SAMPLES-1:0] wr_mask;
      integer m;
      wire [ZS_ADDR_W-1:0] wb_rd_addr = ram_addr(
          rd_s0_x[BANK*QUAD_COORD_W+:QUAD_COORD_W], rd_s0_y[BANK*QUAD_COORD_W+:QUAD_COORD_W]
      );
      wire [ZS_ADDR_W-1:0] wb_wr_addr = ram_addr(
          wr_s0_x[BANK*QUAD_COORD_W+:QUAD_COORD_W], wr_s0_y[BANK*QUAD_COORD_W+:QUAD_COORD_W]
      );

      always @(*) begin
        rd_en   = 1'b0;
        rd_addr = {ZS_ADDR_W{1'b0}};
        for (m = 0; m < PIPES; m = m + 1) begin
          if (p_in_valid[m] && p_in_test[m] && {p_in_set[m], p_in_bank[m]} == INDEX) begin
            rd_en   = 1'b1;
            rd_addr = p_in_addr[m*ZS_ADDR_W+:ZS_ADDR_W];
          end
        end
        if (wb_rd_grant[BANK] && rd_s0_set[BANK] == INDEX[1]) begin
          rd_en   = 1'b1;
          rd_addr = wb_rd_addr;
        end

        wr_en   = 1'b0;
        wr_addr = {ZS_ADDR_W{1'b0}};
        wr_data = {ZS_QUAD_W{1'b0}};
        wr_mask = {QUAD_SAMPLES{1'b0}};
        for (m = 0; m < PIPES; m = m + 1) begin
          if (p_wr_valid[m] && {p_wr_set[m], p_wr_bank[m]} == INDEX) begin
            wr_en   = 1'b1;
            wr_addr = p_wr_addr[m*ZS_ADDR_W+:ZS_ADDR_W];
            wr_data = p_wr_data[m*ZS_QUAD_W+:ZS_QUAD_W];
            wr_mask = p_wr_mask[m*QUAD_SAMPLES+:QUAD_SAMPLES];
          end
        end
        if (wb_wr_grant[BANK] && wr_s0_set[BANK] == INDEX[1]) begin
          wr_en   = 1'b1;
          wr_addr = wb_wr_addr;
          wr_data = wr_s0_data[BANK*ZS_QUAD_W+:ZS_QUAD_W];
          wr_mask = wr_s0_mask[BANK*QUAD_SAMPLES+:QUAD_SAMPLES];
        end
      end

      chd_ram_1r1w #(
          .WIDTH(ZS_QUAD_W),
          .DEPTH(RAM_WORDS),
          .LANE_WIDTH(ZS_SAMPLE_W)
      ) u_ram (
          .clk(clk),
          .wr_en(wr_en),
          .wr_addr(wr_addr),
          .wr_data(wr_data),
          .wr_mask(wr_mask),
          .rd_en(rd_en),
          .rd_addr(rd_addr),
          .rd_data(ram_rd_data[r*ZS_QUAD_W+:ZS_QUAD_W])
      );
    end
  endgenerate

  // store reads: clear value or ram, two cycles after the grant
  reg [BANKS-1:0] rd_s1_valid;
  reg [BANKS-1:0] rd_s1_set;
  reg [BANKS-1:0] rd_s1_clear;
  reg [BANKS*ZS_SAMPLE_W-1:0] rd_s1_clear_value;

  generate
    for (r = 0; r < BANKS; r = r + 1) begin : g_wb_read
      wire [QUAD_COORD_W-1:0] quad_x = rd_s0_x[r*QUAD_COORD_W+:QUAD_COORD_W];
      wire [QUAD_COORD_W-1:0] quad_y = rd_s0_y[r*QUAD_COORD_W+:QUAD_COORD_W];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_s1_valid[r] <= 1'b0;
          zs_wb_rd_valid[r] <= 1'b0;
        end else begin
          rd_s1_valid[r] <= wb_rd_grant[r];
          zs_wb_rd_valid[r] <= rd_s1_valid[r];
        end
      end

      always @(posedge clk) begin
        if (wb_rd_grant[r]) begin
          rd_s1_set[r] <= rd_s0_set[r];
          rd_s1_clear[r] <= clear_flag[{rd_s0_set[r], quad_y, quad_x}];
          rd_s1_clear_value[r*ZS_SAMPLE_W+:ZS_SAMPLE_W] <=
              block_clear_value[{rd_s0_set[r], block_of(
              quad_x, quad_y
          )}*ZS_SAMPLE_W+:ZS_SAMPLE_W];
        end
        if (rd_s1_valid[r]) begin
          zs_wb_rd_data[r*ZS_QUAD_W+:ZS_QUAD_W] <= rd_s1_clear[r] ?
              {QUAD_SAMPLES{rd_s1_clear_value[r*ZS_SAMPLE_W+:ZS_SAMPLE_W]}} :
              ram_rd_data[{rd_s1_set[r], r[0]}*ZS_QUAD_W+:ZS_QUAD_W];
        end
      end
    end
  endgenerate

  assign wb_idle = ~|rd_s0_valid & ~|rd_s1_valid & ~|zs_wb_rd_valid & ~|wr_s0_valid;

endmodule
