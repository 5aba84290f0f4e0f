/* verilator lint_off UNUSEDPARAM */
module chd_be_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic fe_abort,
    input logic fe_pass_valid,
    input logic fe_pass_ready,
    input logic be_release_valid,
    input logic be_coarse_req_valid,
    input logic be_fault_valid,
    input logic [7:0] be_fault_code,
    input logic be_quiet,
    input logic m_be_awvalid,
    input logic m_be_awready,
    input logic [3:0] m_be_awid,
    input logic [31:0] m_be_awaddr,
    input logic [7:0] m_be_awlen,
    input logic [2:0] m_be_awsize,
    input logic [1:0] m_be_awburst,
    input logic m_be_wvalid,
    input logic m_be_wready,
    input logic m_be_wlast,
    input logic m_be_bready,
    input logic m_be_arvalid,
    input logic m_be_arready,
    input logic [3:0] m_be_arid,
    input logic [31:0] m_be_araddr,
    input logic [7:0] m_be_arlen,
    input logic [2:0] m_be_arsize,
    input logic [1:0] m_be_arburst,
    input logic m_be_rready,
    input logic [QUADS_PER_CLOCK-1:0] shreq_valid,
    input logic [QUADS_PER_CLOCK-1:0] shrsp_ready,
    // internal
    input logic [2:0] fault_push,
    input logic [2:0] fault_push_ready
);
  /* verilator lint_on UNUSEDPARAM */

  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // quiet in reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !(fe_pass_valid && fe_pass_ready) && !be_release_valid &&
    !be_coarse_req_valid && !be_fault_valid && !m_be_awvalid && !m_be_wvalid && !m_be_arvalid &&
    !m_be_bready && !m_be_rready && shreq_valid == 0 && shrsp_ready == 0);

  // master requests hold and follow the burst rules of the specification
  a_aw_hold :
  assert property (p_hold(
      m_be_awvalid, m_be_awready, {m_be_awid, m_be_awaddr, m_be_awlen, m_be_awsize, m_be_awburst}
  ));
  a_ar_hold :
  assert property (p_hold(
      m_be_arvalid, m_be_arready, {m_be_arid, m_be_araddr, m_be_arlen, m_be_arsize, m_be_arburst}
  ));
  a_w_hold :
  assert property (p_hold(m_be_wvalid, m_be_wready, m_be_wlast));
  a_aw_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_be_awvalid |->
    m_be_awsize == 3'd5 && m_be_awburst == 2'b01 && m_be_awlen < 16 && m_be_awaddr[4:0] == 0 &&
    (m_be_awaddr[11:5] + m_be_awlen) < 128);
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n) m_be_arvalid |->
    m_be_arsize == 3'd5 && m_be_arburst == 2'b01 && m_be_arlen < 16 && m_be_araddr[4:0] == 0 &&
    (m_be_araddr[11:5] + m_be_arlen) < 128);

  // requester in the top id bits: pfetch reads, wb reads and writes
  a_aw_requester :
  assert property (@(posedge clk) disable iff (!rst_n) m_be_awvalid |-> m_be_awid[3:2] == 2'd1);
  a_ar_requester :
  assert property (@(posedge clk) disable iff (!rst_n) m_be_arvalid |-> m_be_arid[3:2] <= 2'd1);

  // every fault report reaches the front end; codes of the back end only
  a_fault_kept :
  assert property (@(posedge clk) disable iff (!rst_n) (fault_push & ~fault_push_ready) == 0);
  a_fault_code :
  assert property (@(posedge clk) disable iff (!rst_n) be_fault_valid |->
    be_fault_code == 8'd6 || be_fault_code == 8'd8 || be_fault_code == 8'd9 || be_fault_code == 8'd11);

  // no pass is released from the second clock of an abort, since wb sees
  // the abort a clock late; the front end ignores a release inside an abort
  a_no_release_in_abort :
  assert property (@(posedge clk) disable iff (!rst_n) fe_abort && $past(fe_abort) |-> !be_release_valid);

  // quiet means no request leaves
  a_quiet_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_quiet |-> !m_be_arvalid && !m_be_awvalid && !m_be_wvalid && shreq_valid == 0);

endmodule

bind chd_be chd_be_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_be_checker (.*);
