module chd_zs_early_checker (
    input logic clk,
    input logic rst_n,
    input logic bary_write,
    input logic bary_leave,
    input logic bary_read,
    input logic e_valid,
    input logic e_quads,
    input logic [2:0] bary_write_ptr,
    input logic [2:0] bary_read_ptr
);

  // the barycentrics queue never overruns and is never read empty
  logic [3:0] held;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) held <= '0;
    else held <= held + bary_write - bary_leave;
  end

  a_bary_room :
  assert property (@(posedge clk) disable iff (!rst_n) bary_write |-> held < 8);
  a_bary_level :
  assert property (@(posedge clk) disable iff (!rst_n) held[2:0] == bary_write_ptr - bary_read_ptr);
  a_bary_queued :
  assert property (@(posedge clk) disable iff (!rst_n) e_valid && e_quads |-> held != 0);
  a_bary_read_once :
  assert property (@(posedge clk) disable iff (!rst_n) bary_read |-> $past(bary_leave));

endmodule

bind chd_zs_early chd_zs_early_checker u_chd_zs_early_checker (.*);
