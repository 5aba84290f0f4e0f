module chd_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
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
    output reg  [      WIDTH-1:0] pop_data,
    output reg  [$clog2(DEPTH):0] level
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam LEVEL_W = ADDR_W + 1;
  localparam [LEVEL_W-1:0] FULL = DEPTH[LEVEL_W-1:0];
  localparam [LEVEL_W-1:0] ONE = {{ADDR_W{1'b0}}, 1'b1};

  reg [WIDTH-1:0] entries[0:DEPTH-1];
  reg not_full;
  reg [ADDR_W-1:0] write_ptr;
  reg [ADDR_W-1:0] read_ptr;
  reg [LEVEL_W-1:0] level_next;

  wire push_fire = push_valid & push_ready;
  wire pop_fire = pop_valid & pop_ready;
  wire [ADDR_W-1:0] read_ptr_plus = read_ptr + 1'b1;

  // the head is kept in pop_data as well as in the array, so the next head
  // comes from the array when two or more are held, else from the push
  wire head_from_array = pop_fire & (level > ONE);
  wire head_from_push = push_fire & (pop_fire ? (level == ONE) : (level == 0));

  always @(*) begin
    case ({
      push_fire, pop_fire
    })
      2'b10:   level_next = level + ONE;
      2'b01:   level_next = level - ONE;
      default: level_next = level;
    endcase
  end

  // push_ready is gated by rst_n so that it is low in reset yet high in the
  // first cycle after it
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
      if (pop_fire) begin
        read_ptr <= read_ptr_plus;
      end
      level     <= level_next;
      not_full  <= (level_next != FULL);
      pop_valid <= (level_next != 0);
    end
  end

  // storage and head register
  always @(posedge clk) begin
    if (push_fire) begin
      entries[write_ptr] <= push_data;
    end
    if (head_from_array) begin
      pop_data <= entries[read_ptr_plus];
    end else if (head_from_push) begin
      pop_data <= push_data;
    end
  end

endmodule
