module chd_setup_record_checker (
    input logic clk,
    input logic rst_n,
    input logic fe_abort,
    input logic push,
    input logic read_payload,
    input logic [4:0] write_slot,
    input logic [4:0] read_slot,
    input logic beat_valid,
    input logic beat_ready,
    input logic beat_marker,
    input logic beat_buffer,
    input logic [31:0] beat_addr,
    input logic [255:0] beat_data
);

  // the payload ring never holds more items than the pipeline has slots
  a_ring_depth :
  assert property (@(posedge clk) disable iff (!rst_n)
      !fe_abort |-> 5'(write_slot - read_slot) <= 5'd29);

  // beats to the writer hold until taken
  a_beat_hold :
  assert property (@(posedge clk) disable iff (!rst_n || fe_abort)
      beat_valid && !beat_ready |=> beat_valid && $stable(
      {beat_marker, beat_buffer, beat_addr, beat_data}
  ));

  // record beats are aligned to their 32-byte slot
  a_beat_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) beat_valid && !beat_marker |->
      beat_addr[4:0] == 5'd0);

  c_ring_busy :
  cover property (@(posedge clk) push && read_payload);

endmodule

bind chd_setup_record chd_setup_record_checker u_chd_setup_record_checker (.*);
