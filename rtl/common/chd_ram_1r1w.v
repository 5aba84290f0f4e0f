module chd_ram_1r1w #(
    parameter WIDTH = 64,
    parameter DEPTH = 64,
    parameter LANE_WIDTH = 8,
    // read only where the macros are mapped
    /* verilator lint_off UNUSEDPARAM */
    parameter ALLOW_MACROS = 1
    /* verilator lint_on UNUSEDPARAM */
) (
    input  wire                        clk,
    input  wire                        wr_en,
    input  wire [   $clog2(DEPTH)-1:0] wr_addr,
    input  wire [           WIDTH-1:0] wr_data,
    input  wire [WIDTH/LANE_WIDTH-1:0] wr_mask,
    input  wire                        rd_en,
    input  wire [   $clog2(DEPTH)-1:0] rd_addr,
    output wire [           WIDTH-1:0] rd_data
);

  localparam LANES = WIDTH / LANE_WIDTH;

  // a read and a write of one address in the same cycle return the old
  // contents, and callers that need the new data forward it themselves

`ifdef CHD_ASAP7_MACROS

  localparam ADDR_W = $clog2(DEPTH);

  // fakeregfile macros, one read and one write port with a bit mask
  localparam MACROS = 3;

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 64;
        1: macro_width = 64;
        default: macro_width = 46;
      endcase
    end
  endfunction

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 128;
        1: macro_depth = 64;
        default: macro_depth = 32;
      endcase
    end
  endfunction

  // footprint in um2 with the 2 um placement halo
  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        0: macro_area = 465;
        1: macro_area = 396;
        default: macro_area = 210;
      endcase
    end
  endfunction

  function integer macro_count;
    input integer kind;
    input integer width;
    input integer depth;
    begin
      macro_count = ((width + macro_width(kind) - 1) / macro_width(kind)) *
          ((depth + macro_depth(kind) - 1) / macro_depth(kind));
    end
  endfunction

  // least footprint, then fewest macros
  function integer best_macro;
    input integer width;
    input integer depth;
    integer kind;
    integer best_area;
    integer area;
    begin
      best_macro = 0;
      best_area  = macro_count(0, width, depth) * macro_area(0);
      for (kind = 1; kind < MACROS; kind = kind + 1) begin
        area = macro_count(kind, width, depth) * macro_area(kind);
        if (area < best_area || (area == best_area && macro_count(
                kind, width, depth
            ) < macro_count(
                best_macro, width, depth
            ))) begin
          best_macro = kind;
          best_area  = area;
        end
      end
    end
  endfunction

  localparam KIND = best_macro(WIDTH, DEPTH);
  localparam MACRO_W = macro_width(KIND);
  localparam MACRO_DEPTH = macro_depth(KIND);
  localparam MACRO_ADDR_W = $clog2(MACRO_DEPTH);
  localparam COLUMNS = (WIDTH + MACRO_W - 1) / MACRO_W;
  localparam ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
  localparam ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

  // arrays below 2,048 bits stay in flops. From there on a register file
  // macro with its halo is well under half the area of the flops and read
  // multiplexer it replaces. An array is tiled, leaving rows or columns unused
  // where its size is not a multiple of the macro's. A caller clears
  // ALLOW_MACROS to keep a larger array in flops.
  localparam USE_MACROS = ALLOW_MACROS && ((WIDTH * DEPTH) >= 2048);

`else

  localparam USE_MACROS = 0;

`endif

  generate
    if (USE_MACROS) begin : g_macro
`ifdef CHD_ASAP7_MACROS
      wire [   MACRO_ADDR_W-1:0] write_local;
      wire [   MACRO_ADDR_W-1:0] read_local;
      wire [          ROW_W-1:0] write_row;
      wire [          ROW_W-1:0] read_row;
      reg  [          ROW_W-1:0] read_row_q;
      wire [          WIDTH-1:0] bit_mask;
      wire [COLUMNS*MACRO_W-1:0] padded_wdata;
      wire [COLUMNS*MACRO_W-1:0] padded_mask;
      wire [COLUMNS*MACRO_W-1:0] row_rdata    [0:ROWS-1];

      genvar l, r, c;
      for (l = 0; l < LANES; l = l + 1) begin : g_lane
        assign bit_mask[l*LANE_WIDTH+:LANE_WIDTH] = {LANE_WIDTH{wr_mask[l]}};
      end

      if (ADDR_W > MACRO_ADDR_W) begin : g_split
        assign write_local = wr_addr[MACRO_ADDR_W-1:0];
        assign read_local  = rd_addr[MACRO_ADDR_W-1:0];
        assign write_row   = wr_addr[ADDR_W-1:MACRO_ADDR_W];
        assign read_row    = rd_addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_exact
        assign write_local = wr_addr;
        assign read_local  = rd_addr;
        assign write_row   = 1'b0;
        assign read_row    = 1'b0;
      end else begin : g_short
        assign write_local = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, wr_addr};
        assign read_local  = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, rd_addr};
        assign write_row   = 1'b0;
        assign read_row    = 1'b0;
      end

      if (COLUMNS * MACRO_W > WIDTH) begin : g_pad
        assign padded_wdata = {{(COLUMNS * MACRO_W - WIDTH) {1'b0}}, wr_data};
        assign padded_mask  = {{(COLUMNS * MACRO_W - WIDTH) {1'b0}}, bit_mask};
      end else begin : g_full
        assign padded_wdata = wr_data;
        assign padded_mask  = bit_mask;
      end

      always @(posedge clk) begin
        if (rd_en) begin
          read_row_q <= read_row;
        end
      end

      assign rd_data = row_rdata[read_row_q][WIDTH-1:0];

      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire write_select = wr_en & (write_row == r);
        wire read_select = rd_en & (read_row == r);
        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          wire [MACRO_W-1:0] column_rdata;
          assign row_rdata[r][c*MACRO_W+:MACRO_W] = column_rdata;
          if (KIND == 0) begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (clk),
                .wen_in   (write_select),
                .waddr_in (write_local),
                .wdata_in (padded_wdata[c*MACRO_W+:MACRO_W]),
                .wmask_in (padded_mask[c*MACRO_W+:MACRO_W]),
                .rclk     (clk),
                .ren_in   (read_select),
                .raddr_in (read_local),
                .rdata_out(column_rdata)
            );
          end else if (KIND == 1) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (clk),
                .wen_in   (write_select),
                .waddr_in (write_local),
                .wdata_in (padded_wdata[c*MACRO_W+:MACRO_W]),
                .wmask_in (padded_mask[c*MACRO_W+:MACRO_W]),
                .rclk     (clk),
                .ren_in   (read_select),
                .raddr_in (read_local),
                .rdata_out(column_rdata)
            );
          end else begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (clk),
                .wen_in   (write_select),
                .waddr_in (write_local),
                .wdata_in (padded_wdata[c*MACRO_W+:MACRO_W]),
                .wmask_in (padded_mask[c*MACRO_W+:MACRO_W]),
                .rclk     (clk),
                .ren_in   (read_select),
                .raddr_in (read_local),
                .rdata_out(column_rdata)
            );
          end
        end
      end
`endif
    end else begin : g_flop
      reg [WIDTH-1:0] entries[0:DEPTH-1];
      reg [WIDTH-1:0] read_data;
      integer lane;

      always @(posedge clk) begin
        if (wr_en) begin
          for (lane = 0; lane < LANES; lane = lane + 1) begin
            if (wr_mask[lane]) begin
              entries[wr_addr][lane*LANE_WIDTH+:LANE_WIDTH] <= wr_data[lane*LANE_WIDTH+:LANE_WIDTH];
            end
          end
        end
        if (rd_en) begin
          read_data <= entries[rd_addr];
        end
      end

      assign rd_data = read_data;
    end
  endgenerate

endmodule
