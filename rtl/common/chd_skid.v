module chd_skid #(
    parameter WIDTH = 32,
    parameter GATE_READY = 1
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             in_valid,
    output wire             in_ready,
    input  wire [WIDTH-1:0] in_data,
    output reg              out_valid,
    input  wire             out_ready,
    output reg  [WIDTH-1:0] out_data
);

  reg              skid_valid;
  reg  [WIDTH-1:0] skid_data;

  wire             in_fire = in_valid & in_ready;
  wire             out_free = ~out_valid | out_ready;

  // a beat only lands in the skid register while the output register is
  // stalled
  generate
    if (GATE_READY) begin : g_gated
      // in_ready is gated by rst_n so that it is low in reset yet high in the
      // first cycle after it
      assign in_ready = ~skid_valid & rst_n;
    end else begin : g_register
      // in_ready comes from the register alone, to keep the reset off the
      // wide enables behind it. A beat offered in reset is not taken, because
      // the control registers are held, and a port that must show a low ready
      // in reset gates its own.
      assign in_ready = ~skid_valid;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else begin
      if (out_free) begin
        out_valid  <= skid_valid | in_fire;
        skid_valid <= 1'b0;
      end else if (in_fire) begin
        skid_valid <= 1'b1;
      end
    end
  end

  // datapath
  always @(posedge clk) begin
    if (out_free && skid_valid) begin
      out_data <= skid_data;
    end else if (out_free && in_fire) begin
      out_data <= in_data;
    end
    if (!out_free && in_fire) begin
      skid_data <= in_data;
    end
  end

endmodule
