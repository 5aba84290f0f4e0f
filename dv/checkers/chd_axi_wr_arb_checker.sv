module chd_axi_wr_arb_checker #(
    parameter REQUESTERS = 2,
    parameter ID_WIDTH   = 2,
    parameter GATE_READY = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [         REQUESTERS-1:0] req_awvalid,
    input logic [         REQUESTERS-1:0] req_awready,
    input logic [REQUESTERS*ID_WIDTH-1:0] req_awid,
    input logic [      REQUESTERS*32-1:0] req_awaddr,
    input logic [       REQUESTERS*8-1:0] req_awlen,
    input logic [       REQUESTERS*3-1:0] req_awsize,
    input logic [       REQUESTERS*2-1:0] req_awburst,
    input logic [         REQUESTERS-1:0] req_wvalid,
    input logic [         REQUESTERS-1:0] req_wready,
    input logic [     REQUESTERS*256-1:0] req_wdata,
    input logic [      REQUESTERS*32-1:0] req_wstrb,
    input logic [         REQUESTERS-1:0] req_wlast,
    input logic [         REQUESTERS-1:0] req_bvalid,
    input logic [         REQUESTERS-1:0] req_bready,
    input logic [REQUESTERS*ID_WIDTH-1:0] req_bid,
    input logic [       REQUESTERS*2-1:0] req_bresp,

    input logic                                   m_awvalid,
    input logic                                   m_awready,
    input logic [ID_WIDTH+$clog2(REQUESTERS)-1:0] m_awid,
    input logic [                           31:0] m_awaddr,
    input logic [                            7:0] m_awlen,
    input logic [                            2:0] m_awsize,
    input logic [                            1:0] m_awburst,
    input logic                                   m_wvalid,
    input logic                                   m_wready,
    input logic [                          255:0] m_wdata,
    input logic [                           31:0] m_wstrb,
    input logic                                   m_wlast,
    input logic                                   m_bvalid,
    input logic                                   m_bready,
    input logic [ID_WIDTH+$clog2(REQUESTERS)-1:0] m_bid,
    input logic [                            1:0] m_bresp,

    // burst grant inside the arbiter
    input logic                                                 grant,
    input logic [(REQUESTERS > 1 ? $clog2(REQUESTERS) : 1)-1:0] grant_index
);

  localparam INDEX_W = $clog2(REQUESTERS);
  localparam M_ID_W = ID_WIDTH + INDEX_W;
  localparam W_W = 256 + 32 + 1;
  localparam AW_W = ID_WIDTH + 32 + 8 + 3 + 2;

  function automatic int id_index(input logic [M_ID_W-1:0] id);
    return (INDEX_W == 0) ? 0 : int'(id) >> ID_WIDTH;
  endfunction

  property p_hold(valid, ready, payload);
    @(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // quiet in reset, and the requester readies low there unless left ungated
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |->
    (req_awready == 0 && req_wready == 0 || GATE_READY == 0) && req_bvalid == 0 &&
    !m_awvalid && !m_wvalid && !m_bready);
  a_bready_after_reset :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !m_bready);

  // master handshakes hold
  wire [M_ID_W+44:0] m_aw_payload = {m_awid, m_awaddr, m_awlen, m_awsize, m_awburst};
  wire [W_W-1:0] m_w_payload = {m_wdata, m_wstrb, m_wlast};
  wire [M_ID_W+1:0] m_b_payload = {m_bid, m_bresp};

  a_m_aw_hold :
  assert property (p_hold(m_awvalid, m_awready, m_aw_payload));
  a_m_w_hold :
  assert property (p_hold(m_wvalid, m_wready, m_w_payload));
  a_m_b_hold :
  assert property (p_hold(m_bvalid, m_bready, m_b_payload));
  a_m_b_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_bvalid |-> id_index(m_bid) < REQUESTERS);

  // requester handshakes hold
  // payloads are written out in full because Verilator 5.052 samples a wire
  // declared inside a generate block wrongly in $stable
  for (genvar i = 0; i < REQUESTERS; i++) begin : g_requester
    a_aw_hold :
    assert property (p_hold(
        req_awvalid[i],
        req_awready[i],
        {
          req_awid[i*ID_WIDTH+:ID_WIDTH],
          req_awaddr[i*32+:32],
          req_awlen[i*8+:8],
          req_awsize[i*3+:3],
          req_awburst[i*2+:2]
        }
    ));
    a_w_hold :
    assert property (p_hold(
        req_wvalid[i], req_wready[i], {req_wdata[i*256+:256], req_wstrb[i*32+:32], req_wlast[i]}
    ));
    a_b_hold :
    assert property (p_hold(
        req_bvalid[i], req_bready[i], {req_bid[i*ID_WIDTH+:ID_WIDTH], req_bresp[i*2+:2]}
    ));
  end

  // scoreboards
  int requester;
  logic [AW_W-1:0] aw_held[REQUESTERS][$];
  logic [W_W-1:0] w_held[REQUESTERS][$];
  logic [ID_WIDTH+1:0] b_held[REQUESTERS][$];
  int aw_order[$];
  int w_order[$];
  int w_granted[REQUESTERS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < REQUESTERS; i++) begin
        aw_held[i].delete();
        w_held[i].delete();
        b_held[i].delete();
        w_granted[i] = 0;
      end
      aw_order.delete();
      w_order.delete();
    end else begin
      // master aw in grant order, each the oldest aw of its requester
      if (m_awvalid && m_awready) begin
        requester = id_index(m_awid);
        a_aw_order : assert (aw_order.size() != 0 && requester == aw_order[0]);
        a_aw_known :
        assert (requester < REQUESTERS && aw_held[requester].size() != 0 &&
          aw_held[requester][0] == {m_awid[ID_WIDTH-1:0], m_awaddr, m_awlen, m_awsize, m_awburst});
        if (requester < REQUESTERS && aw_held[requester].size() != 0)
          aw_held[requester].pop_front();
        if (aw_order.size() != 0) aw_order.pop_front();
      end

      // master w beats in grant order, each the oldest beat of its requester
      if (m_wvalid && m_wready) begin
        a_w_granted : assert (w_order.size() != 0);
        if (w_order.size() != 0) begin
          requester = w_order[0];
          a_w_known :
          assert (w_held[requester].size() != 0 &&
            w_held[requester][0] == {m_wdata, m_wstrb, m_wlast});
          if (w_held[requester].size() != 0) w_held[requester].pop_front();
          if (m_wlast) w_order.pop_front();
        end
      end

      if (grant) begin
        aw_order.push_back(int'(grant_index));
        w_order.push_back(int'(grant_index));
        w_granted[grant_index]++;
      end

      // b goes back to the requester named in the id, in arrival order
      if (m_bvalid && m_bready && id_index(m_bid) < REQUESTERS) begin
        b_held[id_index(m_bid)].push_back({m_bid[ID_WIDTH-1:0], m_bresp});
      end

      for (int i = 0; i < REQUESTERS; i++) begin
        if (req_bvalid[i] && req_bready[i]) begin
          a_b_known :
          assert (b_held[i].size() != 0 &&
            b_held[i][0] == {req_bid[i*ID_WIDTH+:ID_WIDTH], req_bresp[i*2+:2]});
          if (b_held[i].size() != 0) b_held[i].pop_front();
        end
        if (req_awvalid[i] && req_awready[i]) begin
          aw_held[i].push_back({
                               req_awid[i*ID_WIDTH+:ID_WIDTH],
                               req_awaddr[i*32+:32],
                               req_awlen[i*8+:8],
                               req_awsize[i*3+:3],
                               req_awburst[i*2+:2]
                               });
        end

        // a requester's w beat is only taken while one of its bursts is granted
        if (req_wvalid[i] && req_wready[i]) begin
          a_w_open : assert (w_granted[i] > 0);
          w_held[i].push_back({req_wdata[i*256+:256], req_wstrb[i*32+:32], req_wlast[i]});
          if (req_wlast[i]) w_granted[i]--;
        end
      end
    end
  end

endmodule

bind chd_axi_wr_arb chd_axi_wr_arb_checker #(
    .REQUESTERS(REQUESTERS),
    .ID_WIDTH  (ID_WIDTH),
    .GATE_READY(GATE_READY)
) u_chd_axi_wr_arb_checker (.*);
