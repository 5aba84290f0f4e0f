module chd_zs_tiles (
    clk,
    rst_n,
    p_in_valid,
    p_in_test,
    p_in_set,
    p_in_bank,
    p_in_addr,
    p_s1_test,
    p_s1_set,
    p_s1_bank,
    p_s1_write,
    p_s1_data,
    p_s1_mask,
    ram_view,
    wb_read_claim,
    wb_read_claim_next,
    write_test,
    write_addr,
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

  // every sample mask bit is registered in four copies, each driving a
  // quarter of the sample's macro mask pins
  localparam MASK_COPIES = 4;
  localparam PIN_LANE_W = ZS_SAMPLE_W / MASK_COPIES;
  localparam PIN_MASK_W = QUAD_SAMPLES * MASK_COPIES;

  input wire clk;
  input wire rst_n;

  // stage 0 reads of the test pipes
  input wire [PIPES-1:0] p_in_valid;
  input wire [PIPES-1:0] p_in_test;
  input wire [PIPES-1:0] p_in_set;
  input wire [PIPES-1:0] p_in_bank;
  input wire [PIPES*ZS_ADDR_W-1:0] p_in_addr;

  // stage 1 results of the test pipes, written one clock later
  input wire [PIPES-1:0] p_s1_test;
  input wire [PIPES-1:0] p_s1_set;
  input wire [PIPES-1:0] p_s1_bank;
  input wire [PIPES-1:0] p_s1_write;
  input wire [PIPES*ZS_QUAD_W-1:0] p_s1_data;
  input wire [PIPES*QUAD_SAMPLES-1:0] p_s1_mask;

  // each buffer's stage 1 contents: clear value or ram, under newer writes
  output wire [RAMS*ZS_QUAD_W-1:0] ram_view;

  // buffers that wb reads this clock and in the next, and the test writes to
  // each buffer
  output wire [RAMS-1:0] wb_read_claim;
  output wire [RAMS-1:0] wb_read_claim_next;
  output wire [RAMS-1:0] write_test;
  output wire [RAMS*ZS_ADDR_W-1:0] write_addr;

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

  // ram words take only some of the coordinate bits
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [ZS_ADDR_W-1:0] ram_addr;
    input [QUAD_COORD_W-1:0] quad_x;
    input [QUAD_COORD_W-1:0] quad_y;
    begin
      ram_addr = {quad_y, quad_x[QUAD_COORD_W-1:1]};
    end
  endfunction

  function automatic [PIXEL_BLOCK_W-1:0] block_of_addr;
    input [ZS_ADDR_W-1:0] addr;
    begin
      block_of_addr = {addr[ZS_ADDR_W-1:QUAD_COORD_W+1], addr[QUAD_COORD_W-2:1]};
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
  wire [BANKS-1:0] rd_s0_set;
  wire [BANKS*QUAD_COORD_W-1:0] rd_s0_x;
  wire [BANKS*QUAD_COORD_W-1:0] rd_s0_y;

  generate
    for (r = 0; r < BANKS; r = r + 1) begin : g_wb_skid
      chd_skid #(
          .WIDTH(WB_RD_W),
          .GATE_READY(0)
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
          .out_ready(rd_s0_valid[r]),
          .out_data({
            rd_s0_set[r],
            rd_s0_x[r*QUAD_COORD_W+:QUAD_COORD_W],
            rd_s0_y[r*QUAD_COORD_W+:QUAD_COORD_W]
          })
      );

      chd_skid #(
          .WIDTH(WB_WR_W),
          .GATE_READY(0)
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

  // Copy reads always take the read port, and the test pipes hold off the
  // buffer for that clock, because a later tile of the set waits for the
  // block's release. Load writes take the write port of a buffer that no
  // pipe read in the clock before.
  wire [ RAMS-1:0] pipe_owns;
  reg  [BANKS-1:0] wb_wr_grant;

  always @(*) begin
    for (k = 0; k < BANKS; k = k + 1) begin
      wb_wr_grant[k] = wr_s0_valid[k] & ~pipe_owns[{wr_s0_set[k], k[0]}];
    end
  end

  assign wr_s0_ready = wb_wr_grant;

  // wb reads in their second clock
  reg  [BANKS-1:0] rd_s1_valid;
  reg  [BANKS-1:0] rd_s1_set;

  // load writes in the write registers
  wire [ RAMS-1:0] write_load;

  generate
    for (r = 0; r < RAMS; r = r + 1) begin : g_ram
      localparam [1:0] INDEX = r;
      localparam BANK = r % BANKS;

      wire [ZS_ADDR_W-1:0] wb_rd_addr = ram_addr(
          rd_s0_x[BANK*QUAD_COORD_W+:QUAD_COORD_W], rd_s0_y[BANK*QUAD_COORD_W+:QUAD_COORD_W]
      );
      wire [ZS_ADDR_W-1:0] wb_wr_addr = ram_addr(
          wr_s0_x[BANK*QUAD_COORD_W+:QUAD_COORD_W], wr_s0_y[BANK*QUAD_COORD_W+:QUAD_COORD_W]
      );
      wire wb_read = rd_s0_valid[BANK] & (rd_s0_set[BANK] == INDEX[1]);
      wire wb_write = wb_wr_grant[BANK] & (wr_s0_set[BANK] == INDEX[1]);

      // the read skid never stalls, so a read taken now owns its ram next clock
      assign wb_read_claim[r] = wb_read;
      assign wb_read_claim_next[r] = wb_zs_rd_valid[BANK] & zs_wb_rd_ready[BANK] &
          (wb_zs_rd_set[BANK] == INDEX[1]);

      // stage 0 read select
      reg pipe_read;
      reg [ZS_ADDR_W-1:0] pipe_addr;
      integer m;

      always @(*) begin
        pipe_read = 1'b0;
        pipe_addr = {ZS_ADDR_W{1'b0}};
        for (m = 0; m < PIPES; m = m + 1) begin
          if (p_in_valid[m] && p_in_test[m] && {p_in_set[m], p_in_bank[m]} == INDEX) begin
            pipe_read = 1'b1;
            pipe_addr = p_in_addr[m*ZS_ADDR_W+:ZS_ADDR_W];
          end
        end
      end

      wire rd_en = pipe_read | wb_read;
      wire [ZS_ADDR_W-1:0] rd_addr = wb_read ? wb_rd_addr : pipe_addr;

      // stage 1: the word read, its clear state and the pipe that owns it
      reg read_pipe;
      reg [ZS_ADDR_W-1:0] read_addr;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          read_pipe <= 1'b0;
        end else begin
          read_pipe <= pipe_read;
        end
      end

      always @(posedge clk) begin
        if (rd_en) begin
          read_addr <= rd_addr;
        end
      end

      assign pipe_owns[r] = read_pipe;

      // The clear flag is looked up in stage 1. A test write that ends the
      // cleared state in between writes the whole quad and is forwarded.
      wire read_clear = clear_flag[{INDEX[1], read_addr, INDEX[0]}];
      wire [ZS_SAMPLE_W-1:0] read_clear_value = block_clear_value[{INDEX[1], block_of_addr(
          read_addr
      )}*ZS_SAMPLE_W+:ZS_SAMPLE_W];
      wire [ZS_QUAD_W-1:0] rd_data;

      // write registers, and the write of the clock before, which the
      // stage 1 read did not see
      reg write_en;
      reg write_from_test;
      reg [ZS_ADDR_W-1:0] write_word;
      reg [ZS_QUAD_W-1:0] write_data;
      reg [QUAD_SAMPLES-1:0] write_mask;
      wire [PIN_MASK_W-1:0] pin_mask;
      reg old_en;
      reg [ZS_ADDR_W-1:0] old_word;
      reg [ZS_QUAD_W-1:0] old_data;
      reg [QUAD_SAMPLES-1:0] old_mask;

      reg [ZS_QUAD_W-1:0] view;
      wire old_hit = old_en & (old_word == read_addr);
      wire write_hit = write_en & (write_word == read_addr);
      integer s;

      always @(*) begin
        view = read_clear ? {QUAD_SAMPLES{read_clear_value}} : rd_data;
        for (s = 0; s < QUAD_SAMPLES; s = s + 1) begin
          if (old_hit && old_mask[s]) begin
            view[ZS_SAMPLE_W*s+:ZS_SAMPLE_W] = old_data[ZS_SAMPLE_W*s+:ZS_SAMPLE_W];
          end
          if (write_hit && write_mask[s]) begin
            view[ZS_SAMPLE_W*s+:ZS_SAMPLE_W] = write_data[ZS_SAMPLE_W*s+:ZS_SAMPLE_W];
          end
        end
      end

      assign ram_view[r*ZS_QUAD_W+:ZS_QUAD_W] = view;

      // stage 1 write of the owning pipe; a write to a cleared quad fills it
      reg pipe_write;
      reg [ZS_QUAD_W-1:0] pipe_data;
      reg [QUAD_SAMPLES-1:0] pipe_mask;
      integer n;

      always @(*) begin
        pipe_write = 1'b0;
        pipe_data  = {ZS_QUAD_W{1'b0}};
        pipe_mask  = {QUAD_SAMPLES{1'b0}};
        for (n = 0; n < PIPES; n = n + 1) begin
          if (p_s1_test[n] && {p_s1_set[n], p_s1_bank[n]} == INDEX) begin
            pipe_write = pipe_write | p_s1_write[n];
            pipe_data  = pipe_data | p_s1_data[n*ZS_QUAD_W+:ZS_QUAD_W];
            pipe_mask  = pipe_mask | p_s1_mask[n*QUAD_SAMPLES+:QUAD_SAMPLES];
          end
        end
        if (read_clear) begin
          pipe_mask = {QUAD_SAMPLES{1'b1}};
        end
      end

      // the write registers load on the owner alone, not on the test result
      wire next_load = read_pipe | wb_write;
      wire next_en = read_pipe ? pipe_write : wb_write;
      wire [QUAD_SAMPLES-1:0] next_mask =
          read_pipe ? pipe_mask : wr_s0_mask[BANK*QUAD_SAMPLES+:QUAD_SAMPLES];

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          write_en <= 1'b0;
          old_en   <= 1'b0;
        end else begin
          write_en <= next_en;
          old_en   <= write_en;
        end
      end

      always @(posedge clk) begin
        if (next_load) begin
          write_from_test <= read_pipe;
          write_word <= read_pipe ? read_addr : wb_wr_addr;
          write_data <= read_pipe ? pipe_data : wr_s0_data[BANK*ZS_QUAD_W+:ZS_QUAD_W];
          write_mask <= next_mask;
        end
        if (write_en) begin
          old_word <= write_word;
          old_data <= write_data;
          old_mask <= write_mask;
        end
      end

      // The mask copies differ in reset and enable so that synthesis keeps
      // them apart, which limits each register to eight macro pins.
      genvar c;
      genvar b;
      for (c = 0; c < MASK_COPIES; c = c + 1) begin : g_pin_mask
        wire [QUAD_SAMPLES-1:0] copy;

        for (b = 0; b < QUAD_SAMPLES; b = b + 1) begin : g_sample
          assign pin_mask[b*MASK_COPIES+c] = copy[b];
        end

        if (c == 0) begin : g_logic
          assign copy = write_mask;
        end else if (c == 1) begin : g_load
          reg [QUAD_SAMPLES-1:0] mask_load;
          always @(posedge clk) begin
            mask_load <= next_mask;
          end
          assign copy = mask_load;
        end else begin : g_reset
          reg [QUAD_SAMPLES-1:0] mask_reset;
          always @(posedge clk or negedge rst_n) begin
            if (!rst_n) begin
              mask_reset <= (c == 2) ? {QUAD_SAMPLES{1'b0}} : {QUAD_SAMPLES{1'b1}};
            end else if (next_load) begin
              mask_reset <= next_mask;
            end
          end
          assign copy = mask_reset;
        end
      end

      assign write_load[r] = write_en & ~write_from_test;
      assign write_test[r] = write_en & write_from_test;
      assign write_addr[r*ZS_ADDR_W+:ZS_ADDR_W] = write_word;

      chd_ram_1r1w #(
          .WIDTH(ZS_QUAD_W),
          .DEPTH(RAM_WORDS),
          .LANE_WIDTH(PIN_LANE_W)
      ) u_ram (
          .clk(clk),
          .wr_en(write_en),
          .wr_addr(write_word),
          .wr_data(write_data),
          .wr_mask(pin_mask),
          .rd_en(rd_en),
          .rd_addr(rd_addr),
          .rd_data(rd_data)
      );
    end
  endgenerate

  // store reads two clocks after their grant, and a done pulse for every load
  // write in the clock after it reaches its buffer
  generate
    for (r = 0; r < BANKS; r = r + 1) begin : g_wb_read
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_s1_valid[r] <= 1'b0;
          zs_wb_rd_valid[r] <= 1'b0;
          zs_wb_wr_done[r] <= 1'b0;
        end else begin
          rd_s1_valid[r] <= rd_s0_valid[r];
          zs_wb_rd_valid[r] <= rd_s1_valid[r];
          zs_wb_wr_done[r] <= write_load[r] | write_load[BANKS+r];
        end
      end

      always @(posedge clk) begin
        if (rd_s0_valid[r]) begin
          rd_s1_set[r] <= rd_s0_set[r];
        end
        if (rd_s1_valid[r]) begin
          zs_wb_rd_data[r*ZS_QUAD_W+:ZS_QUAD_W] <=
              ram_view[{rd_s1_set[r], r[0]}*ZS_QUAD_W+:ZS_QUAD_W];
        end
      end
    end
  endgenerate

  assign wb_idle = ~|rd_s0_valid & ~|rd_s1_valid & ~|zs_wb_rd_valid & ~|wr_s0_valid &
      ~|write_load & ~|zs_wb_wr_done;

endmodule
