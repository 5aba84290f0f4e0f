module chd_fifo_ram_checker #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter GATE_READY = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   flush,
    input logic                   push_valid,
    input logic                   push_ready,
    input logic [      WIDTH-1:0] push_data,
    input logic                   pop_valid,
    input logic                   pop_ready,
    input logic [      WIDTH-1:0] pop_data,
    input logic [$clog2(DEPTH):0] level
);

  logic [WIDTH-1:0] held[$];

  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n || flush) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // quiet in reset, and push_ready low there unless the user gates its own
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> (!push_ready || GATE_READY == 0) && !pop_valid &&
      level == 0);

  // ready in the first cycle after reset
  a_ready_after_reset :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> push_ready);

  // pop handshake, broken only by a flush
  a_pop_hold :
  assert property (p_hold(pop_valid, pop_ready, pop_data));

  // flags follow the level, and the head is read out of the RAM one clock
  // after it holds an entry
  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid |-> level != 0);
  a_head_read :
  assert property (@(posedge clk) disable iff (!rst_n || flush) level != 0 && !pop_valid |=> pop_valid);
  a_push_ready :
  assert property (@(posedge clk) disable iff (!rst_n) push_ready == (int'(level) != DEPTH));
  a_no_push_full :
  assert property (@(posedge clk) disable iff (!rst_n) push_valid && push_ready |-> int'(level) < DEPTH);
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) pop_valid && pop_ready |-> level > 0);

  // contents in order, and a flush discards all of them with a push in its cycle
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held.delete();
    end else begin
      a_level : assert (int'(level) == held.size());
      if (pop_valid) begin
        a_head : assert (held.size() != 0 && pop_data == held[0]);
      end
      if (flush) begin
        held.delete();
      end else begin
        if (pop_valid && pop_ready && held.size() != 0) held.pop_front();
        if (push_valid && push_ready) held.push_back(push_data);
      end
    end
  end

endmodule

bind chd_fifo_ram chd_fifo_ram_checker #(
    .WIDTH     (WIDTH),
    .DEPTH     (DEPTH),
    .GATE_READY(GATE_READY)
) u_chd_fifo_ram_checker (.*);
