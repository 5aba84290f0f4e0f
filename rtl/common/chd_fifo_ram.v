module chd_fifo_ram #(
    parameter WIDTH = 64,
    parameter DEPTH = 16,
    // a push_ready that faces no port of the block need not be low in reset
    parameter GATE_READY = 1
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   flush,
    input  wire                   push_valid,
    output wire                   push_ready,
    input  wire [      WIDTH-1:0] push_data,
    output reg                    pop_valid,
    input  wire                   pop_ready,
    output wire [      WIDTH-1:0] pop_data,
    output reg  [$clog2(DEPTH):0] level
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam LEVEL_W = ADDR_W + 1;
  localparam [LEVEL_W-1:0] FULL = DEPTH[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] ONE = {{ADDR_W{1'b0}}, 1'b1};

  reg not_full;
  reg [ADDR_W-1:0] write_ptr;
  reg [ADDR_W-1:0] read_ptr;
  reg [LEVEL_W-1:0] level_next;

  // the push is taken from not_full alone, so rst_n stays off the write enable
  // and the pointer and level enables. A write offered in reset lands in slot
  // 0, which is not counted and is written again before any read.
  wire push_fire = push_valid & not_full;
  wire pop_fire = pop_valid & pop_ready;

  // the head is the read register of the RAM, so an entry is read out once
  // the head is free and its slot can be written again behind the head
  wire [LEVEL_W-1:0] stored = level - {{ADDR_W{1'b0}}, pop_valid};
  wire read_en = (stored != 0) & (~pop_valid | pop_ready) & ~flush;

  always @(*) begin
    case ({
      push_fire, pop_fire
    })
      2'b10:   level_next = level + ONE;
      2'b01:   level_next = level - ONE;
      default: level_next = level;
    endcase
  end

  generate
    if (GATE_READY) begin : g_gated
      assign push_ready = not_full & rst_n;
    end else begin : g_register
      assign push_ready = not_full;
    end
  endgenerate

  // control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr <= {ADDR_W{1'b0}};
      read_ptr  <= {ADDR_W{1'b0}};
      level     <= {LEVEL_W{1'b0}};
      not_full  <= 1'b1;
      pop_valid <= 1'b0;
    end else if (flush) begin
      write_ptr <= {ADDR_W{1'b0}};
      read_ptr  <= {ADDR_W{1'b0}};
      level     <= {LEVEL_W{1'b0}};
      not_full  <= 1'b1;
      pop_valid <= 1'b0;
    end else begin
      if (push_fire) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (read_en) begin
        read_ptr <= read_ptr + 1'b1;
      end
      level     <= level_next;
      not_full  <= (level_next != FULL);
      pop_valid <= read_en | (pop_valid & ~pop_ready);
    end
  end

  // storage
  chd_ram_1r1w #(
      .WIDTH     (WIDTH),
      .DEPTH     (DEPTH),
      .LANE_WIDTH(WIDTH)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push_fire),
      .wr_addr(write_ptr),
      .wr_data(push_data),
      .wr_mask(1'b1),
      .rd_en  (read_en),
      .rd_addr(read_ptr),
      .rd_data(pop_data)
  );

endmodule
