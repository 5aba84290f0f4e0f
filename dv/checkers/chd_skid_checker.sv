module chd_skid_checker #(
    parameter WIDTH = 32,
    parameter GATE_READY = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic [WIDTH-1:0] held[$];

  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // quiet in reset, and ready low there unless the user gates its own
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> (!in_ready || GATE_READY == 0) && !out_valid);

  // ready in the first cycle after reset
  a_ready_after_reset :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> in_ready);

  // output handshake
  a_out_hold :
  assert property (p_hold(out_valid, out_ready, out_data));

  // full throughput: ready stays up while the output drains every cycle
  a_ready_while_draining :
  assert property (@(posedge clk) disable iff (!rst_n)
    in_ready && (!out_valid || out_ready) |=> in_ready);

  // beats leave in order, none lost or duplicated, two held at most
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held.delete();
    end else begin
      if (out_valid && out_ready) begin
        a_out_known : assert (held.size() != 0 && out_data == held[0]);
        if (held.size() != 0) held.pop_front();
      end
      if (in_valid && in_ready) held.push_back(in_data);
      a_two_held : assert (held.size() <= 2);
    end
  end

endmodule

bind chd_skid chd_skid_checker #(
    .WIDTH(WIDTH),
    .GATE_READY(GATE_READY)
) u_chd_skid_checker (.*);
