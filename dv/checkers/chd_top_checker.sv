/* verilator lint_off UNUSEDPARAM */
module chd_top_checker #(
    parameter TILE_SIZE = 32,
    parameter PASS_PRIMS = 2048,
    parameter SAMPLES = 4,
    parameter QUADS_PER_CLOCK = 2
) (
    input logic clk,
    input logic rst_n,
    input logic vs_tready,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic m_fe_awvalid,
    input logic m_fe_awready,
    input logic [3:0] m_fe_awid,
    input logic [31:0] m_fe_awaddr,
    input logic [7:0] m_fe_awlen,
    input logic m_fe_wvalid,
    input logic m_fe_wready,
    input logic m_fe_wlast,
    input logic m_fe_bready,
    input logic m_fe_arvalid,
    input logic m_fe_arready,
    input logic [3:0] m_fe_arid,
    input logic [31:0] m_fe_araddr,
    input logic [7:0] m_fe_arlen,
    input logic m_fe_rready,
    input logic m_be_awvalid,
    input logic m_be_wvalid,
    input logic m_be_bready,
    input logic m_be_arvalid,
    input logic m_be_rready,
    input logic [QUADS_PER_CLOCK-1:0] shreq_valid,
    input logic [QUADS_PER_CLOCK-1:0] shreq_ready,
    input logic [QUADS_PER_CLOCK*9-1:0] shreq_tag,
    input logic [QUADS_PER_CLOCK*11-1:0] shreq_x,
    input logic [QUADS_PER_CLOCK*11-1:0] shreq_y,
    input logic [QUADS_PER_CLOCK*16-1:0] shreq_coverage,
    input logic [QUADS_PER_CLOCK-1:0] shrsp_ready,
    input logic irq,
    input logic cmd_faulted,
    input logic bin_freed
);
  /* verilator lint_on UNUSEDPARAM */

  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // no port takes or offers a transfer in reset, and irq is low
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !vs_tready && !s_axil_awready && !s_axil_wready &&
    !s_axil_bvalid && !s_axil_arready && !s_axil_rvalid && !m_fe_awvalid && !m_fe_wvalid &&
    !m_fe_bready && !m_fe_arvalid && !m_fe_rready && !m_be_awvalid && !m_be_wvalid &&
    !m_be_bready && !m_be_arvalid && !m_be_rready && shreq_valid == 0 && shrsp_ready == 0 && !irq);

  // cmd ends an abort only once bin has freed both pass buffers, so a fault
  // clear that follows at once still finds them free
  a_abort_after_free :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(cmd_faulted) |-> bin_freed);

  // front-end master requests hold
  a_fe_aw_hold :
  assert property (p_hold(m_fe_awvalid, m_fe_awready, {m_fe_awid, m_fe_awaddr, m_fe_awlen}));
  a_fe_ar_hold :
  assert property (p_hold(m_fe_arvalid, m_fe_arready, {m_fe_arid, m_fe_araddr, m_fe_arlen}));
  a_fe_w_hold :
  assert property (p_hold(m_fe_wvalid, m_fe_wready, m_fe_wlast));

  // shader requests hold on every lane
  for (genvar l = 0; l < QUADS_PER_CLOCK; l++) begin : g_lane
    a_shreq_hold :
    assert property (p_hold(
        shreq_valid[l],
        shreq_ready[l],
        {
          shreq_tag[l*9+:9], shreq_x[l*11+:11], shreq_y[l*11+:11], shreq_coverage[l*16+:16]
        }
    ));
  end

endmodule

bind chd_top chd_top_checker #(
    .TILE_SIZE(TILE_SIZE),
    .PASS_PRIMS(PASS_PRIMS),
    .SAMPLES(SAMPLES),
    .QUADS_PER_CLOCK(QUADS_PER_CLOCK)
) u_chd_top_checker (
    .*,
    .cmd_faulted(u_fe.u_cmd.regs.abort_state == 2'd2),
    .bin_freed  (u_fe.u_bin.abort_freed)
);
