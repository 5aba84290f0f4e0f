// fp16 arithmetic results are never denormal and a nan is always 0x7E00
module chd_hp_checker (
    input logic clk,
    input logic en,
    input logic [15:0] y
);

  // every stage has been loaded once three enabled edges have passed
  int enabled;

  initial enabled = 0;

  always @(posedge clk) begin
    if (en && enabled < 3) enabled <= enabled + 1;
  end

  a_no_denormal :
  assert property (@(posedge clk) enabled == 3 |-> !(y[14:10] == 0 && y[9:0] != 0));
  a_quiet_nan :
  assert property (@(posedge clk) enabled == 3 && y[14:10] == 5'h1F && y[9:0] != 0 |-> y == 16'h7E00);

endmodule

bind chd_hp_mul chd_hp_checker u_chd_hp_checker (.*);
bind chd_hp_add chd_hp_checker u_chd_hp_checker (.*);
bind chd_hp_from_fp32 chd_hp_checker u_chd_hp_checker (.*);
