module chd_mask_evict_checker (
    input logic clk,
    input logic rst_n,
    input logic awvalid,
    input logic awready,
    input logic [31:0] awaddr,
    input logic [7:0] awlen,
    input logic wvalid,
    input logic wready,
    input logic [255:0] wdata,
    input logic [31:0] wstrb,
    input logic wlast,
    input logic bvalid,
    input logic bready,
    input logic coarse_en,
    input logic coarse_we,
    input logic update_writing,
    input logic [1:0] bresp,
    input logic ec_drop
);

  // bursts hold even through an abort
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awaddr, awlen}
  ));
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ));

  // one segment: one or two beats inside its 64 bytes
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |->
      awaddr[4:0] == 0 && awlen <= 1 && (awlen == 0 || awaddr[5] == 1'b0));

  // strobes whole 8-byte words, only nonzero ones, at least one per beat
  logic strobes_ok;
  always_comb begin
    strobes_ok = wstrb != 0;
    for (int k = 0; k < 4; k++) begin
      if (wstrb[8*k+:8] != 8'h00 && wstrb[8*k+:8] != 8'hFF) strobes_ok = 1'b0;
      if (wstrb[8*k+:8] == 8'hFF && wdata[64*k+:64] == 64'd0) strobes_ok = 1'b0;
      if (wstrb[8*k+:8] == 8'h00 && wdata[64*k+:64] != 64'd0) strobes_ok = 1'b0;
    end
  end
  a_strobes :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> strobes_ok);

  // a segment never fails the window check in the block, as the pass region
  // was checked when the pass started, so a drop never meets an error
  // response, which the report register would merge
  a_drop_alone :
  assert property (@(posedge clk) disable iff (!rst_n) ec_drop |-> !(bvalid && bready && bresp[1]));

  // the coarse row write is the second half of an update
  a_coarse_write :
  assert property (@(posedge clk) disable iff (!rst_n) coarse_en && coarse_we |-> update_writing);

  // at most one write of a fine segment is outstanding
  logic [25:0] segments[$];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      segments.delete();
    end else begin
      if (awvalid && awready) begin
        for (int i = 0; i < segments.size(); i++) begin
          a_one_write_per_segment : assert (segments[i] != awaddr[31:6]);
        end
        segments.push_back(awaddr[31:6]);
      end
      if (bvalid && bready && segments.size() != 0) segments.pop_front();
    end
  end

endmodule

bind chd_mask_evict chd_mask_evict_checker u_chd_mask_evict_checker (.*);
