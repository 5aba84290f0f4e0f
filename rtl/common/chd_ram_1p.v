module chd_ram_1p #(
    parameter WIDTH = 32,
    parameter DEPTH = 256
) (
    input  wire                     clk,
    input  wire                     en,
    input  wire                     we,
    input  wire [$clog2(DEPTH)-1:0] addr,
    input  wire [        WIDTH-1:0] wdata,
    output wire [        WIDTH-1:0] rdata
);

`ifdef CHD_ASAP7_MACROS

  localparam ADDR_W = $clog2(DEPTH);

  // fakeram7 macros, one port without write mask
  localparam MACROS = 9;

  function integer macro_width;
    input integer kind;
    begin
      case (kind)
        0: macro_width = 256;
        1: macro_width = 256;
        2: macro_width = 39;
        3: macro_width = 32;
        4: macro_width = 34;
        5: macro_width = 64;
        6: macro_width = 21;
        7: macro_width = 25;
        default: macro_width = 28;
      endcase
    end
  endfunction

  function integer macro_depth;
    input integer kind;
    begin
      case (kind)
        0: macro_depth = 256;
        1: macro_depth = 64;
        2: macro_depth = 2048;
        3: macro_depth = 256;
        4: macro_depth = 256;
        5: macro_depth = 128;
        default: macro_depth = 64;
      endcase
    end
  endfunction

  // footprint in um2 with the 2 um placement halo
  function integer macro_area;
    input integer kind;
    begin
      case (kind)
        0: macro_area = 3278;
        1: macro_area = 1892;
        2: macro_area = 4151;
        3: macro_area = 569;
        4: macro_area = 595;
        5: macro_area = 530;
        6: macro_area = 145;
        7: macro_area = 171;
        default: macro_area = 186;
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

  // arrays of up to 4,096 bits stay in flops because the flow accepts them
  // and a macro would cost more area in halo than it saves. Every larger array
  // is tiled, leaving rows or columns unused where its size is not a multiple
  // of the macro's.
  localparam USE_MACROS = (WIDTH * DEPTH) > 4096;

`else

  localparam USE_MACROS = 0;

`endif

  generate
    if (USE_MACROS) begin : g_macro
`ifdef CHD_ASAP7_MACROS
      wire [   MACRO_ADDR_W-1:0] local_addr;
      wire [          ROW_W-1:0] row;
      reg  [          ROW_W-1:0] read_row;
      wire [COLUMNS*MACRO_W-1:0] padded_wdata;
      wire [COLUMNS*MACRO_W-1:0] row_rdata    [0:ROWS-1];

      if (ADDR_W > MACRO_ADDR_W) begin : g_split
        assign local_addr = addr[MACRO_ADDR_W-1:0];
        assign row = addr[ADDR_W-1:MACRO_ADDR_W];
      end else if (ADDR_W == MACRO_ADDR_W) begin : g_exact
        assign local_addr = addr;
        assign row = 1'b0;
      end else begin : g_short
        assign local_addr = {{(MACRO_ADDR_W - ADDR_W) {1'b0}}, addr};
        assign row = 1'b0;
      end

      if (COLUMNS * MACRO_W > WIDTH) begin : g_pad
        assign padded_wdata = {{(COLUMNS * MACRO_W - WIDTH) {1'b0}}, wdata};
      end else begin : g_full
        assign padded_wdata = wdata;
      end

      always @(posedge clk) begin
        if (en && !we) begin
          read_row <= row;
        end
      end

      assign rdata = row_rdata[read_row][WIDTH-1:0];

      genvar r, c;
      for (r = 0; r < ROWS; r = r + 1) begin : g_row
        wire select = en & (row == r);
        for (c = 0; c < COLUMNS; c = c + 1) begin : g_column
          wire [MACRO_W-1:0] column_wdata = padded_wdata[c*MACRO_W+:MACRO_W];
          wire [MACRO_W-1:0] column_rdata;
          assign row_rdata[r][c*MACRO_W+:MACRO_W] = column_rdata;
          if (KIND == 0) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end else if (KIND == 1) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end else if (KIND == 2) begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end else if (KIND == 3) begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end else if (KIND == 4) begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end else if (KIND == 5) begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end else if (KIND == 6) begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end else if (KIND == 7) begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end else begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (select),
                .we_in  (we),
                .addr_in(local_addr),
                .wd_in  (column_wdata),
                .rd_out (column_rdata)
            );
          end
        end
      end
`endif
    end else begin : g_flop
      reg [WIDTH-1:0] entries[0:DEPTH-1];
      reg [WIDTH-1:0] read_data;

      always @(posedge clk) begin
        if (en) begin
          if (we) begin
            entries[addr] <= wdata;
          end else begin
            read_data <= entries[addr];
          end
        end
      end

      assign rdata = read_data;
    end
  endgenerate

endmodule
