module chd_rast_delay_ram #(
    parameter WIDTH = 1,
    parameter DEPTH = 2,
    parameter SLOTS = DEPTH
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             en,
    input  wire [WIDTH-1:0] in,
    output wire [WIDTH-1:0] out
);

  localparam ADDR_W = $clog2(SLOTS);
  localparam LAST_INDEX = SLOTS - 1;
  localparam FIRST_READ = (SLOTS - DEPTH + 1) % SLOTS;
  localparam [ADDR_W-1:0] LAST = LAST_INDEX[ADDR_W-1:0];
  localparam [ADDR_W-1:0] READ_START = FIRST_READ[ADDR_W-1:0];

  // circular buffer of SLOTS entries, of which DEPTH are in use. Each enable
  // writes the newest entry and reads the one DEPTH - 1 places behind it, so
  // the read register holds what the last stage of a shift register would.
  reg [ADDR_W-1:0] write_ptr;
  reg [ADDR_W-1:0] read_ptr;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {ADDR_W{1'b0}};
      read_ptr  <= READ_START;
    end else if (en) begin
      write_ptr <= (write_ptr == LAST) ? {ADDR_W{1'b0}} : write_ptr + 1'b1;
      read_ptr  <= (read_ptr == LAST) ? {ADDR_W{1'b0}} : read_ptr + 1'b1;
    end
  end

  chd_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (SLOTS),
      .LANE_WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (en),
      .wr_addr(write_ptr),
      .wr_data(in),
      .wr_mask(1'b1),
      .rd_en  (en),
      .rd_addr(read_ptr),
      .rd_data(out)
  );

endmodule
