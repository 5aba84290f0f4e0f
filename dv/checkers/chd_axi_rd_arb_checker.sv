module chd_axi_rd_arb_checker #(
    parameter REQUESTERS = 2,
    parameter ID_WIDTH   = 2,
    parameter GATE_READY = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [         REQUESTERS-1:0] req_arvalid,
    input logic [         REQUESTERS-1:0] req_arready,
    input logic [REQUESTERS*ID_WIDTH-1:0] req_arid,
    input logic [      REQUESTERS*32-1:0] req_araddr,
    input logic [       REQUESTERS*8-1:0] req_arlen,
    input logic [       REQUESTERS*3-1:0] req_arsize,
    input logic [       REQUESTERS*2-1:0] req_arburst,
    input logic [         REQUESTERS-1:0] req_rvalid,
    input logic [         REQUESTERS-1:0] req_rready,
    input logic [REQUESTERS*ID_WIDTH-1:0] req_rid,
    input logic [     REQUESTERS*256-1:0] req_rdata,
    input logic [       REQUESTERS*2-1:0] req_rresp,
    input logic [         REQUESTERS-1:0] req_rlast,

    input logic                                   m_arvalid,
    input logic                                   m_arready,
    input logic [ID_WIDTH+$clog2(REQUESTERS)-1:0] m_arid,
    input logic [                           31:0] m_araddr,
    input logic [                            7:0] m_arlen,
    input logic [                            2:0] m_arsize,
    input logic [                            1:0] m_arburst,
    input logic                                   m_rvalid,
    input logic                                   m_rready,
    input logic [ID_WIDTH+$clog2(REQUESTERS)-1:0] m_rid,
    input logic [                          255:0] m_rdata,
    input logic [                            1:0] m_rresp,
    input logic                                   m_rlast
);

  localparam INDEX_W = $clog2(REQUESTERS);
  localparam M_ID_W = ID_WIDTH + INDEX_W;
  localparam AR_W = ID_WIDTH + 32 + 8 + 3 + 2;
  localparam R_W = ID_WIDTH + 256 + 2 + 1;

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
  assert property (@(posedge clk) !rst_n |-> (req_arready == 0 || GATE_READY == 0) && req_rvalid == 0 && !m_arvalid && !m_rready);
  a_rready_after_reset :
  assert property (@(posedge clk) rst_n && !$past(rst_n) |-> !m_rready);

  // master handshakes hold
  wire [ M_ID_W+44:0] m_ar_payload = {m_arid, m_araddr, m_arlen, m_arsize, m_arburst};
  wire [M_ID_W+258:0] m_r_payload = {m_rid, m_rdata, m_rresp, m_rlast};

  a_m_ar_hold :
  assert property (p_hold(m_arvalid, m_arready, m_ar_payload));
  a_m_r_hold :
  assert property (p_hold(m_rvalid, m_rready, m_r_payload));
  a_m_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) m_rvalid |-> id_index(m_rid) < REQUESTERS);

  // requester handshakes hold
  // payloads are written out in full because Verilator 5.052 samples a wire
  // declared inside a generate block wrongly in $stable
  for (genvar i = 0; i < REQUESTERS; i++) begin : g_requester
    a_ar_hold :
    assert property (p_hold(
        req_arvalid[i],
        req_arready[i],
        {
          req_arid[i*ID_WIDTH+:ID_WIDTH],
          req_araddr[i*32+:32],
          req_arlen[i*8+:8],
          req_arsize[i*3+:3],
          req_arburst[i*2+:2]
        }
    ));
    a_r_hold :
    assert property (p_hold(
        req_rvalid[i],
        req_rready[i],
        {
          req_rid[i*ID_WIDTH+:ID_WIDTH], req_rdata[i*256+:256], req_rresp[i*2+:2], req_rlast[i]
        }
    ));
  end

  // scoreboards
  int requester;
  logic [AR_W-1:0] ar_held[REQUESTERS][$];
  logic [R_W-1:0] r_held[REQUESTERS][$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < REQUESTERS; i++) begin
        ar_held[i].delete();
        r_held[i].delete();
      end
    end else begin
      // master ar is the oldest ar of the requester named in its id
      if (m_arvalid && m_arready) begin
        requester = id_index(m_arid);
        a_ar_known :
        assert (requester < REQUESTERS && ar_held[requester].size() != 0 &&
          ar_held[requester][0] == {m_arid[ID_WIDTH-1:0], m_araddr, m_arlen, m_arsize, m_arburst});
        if (requester < REQUESTERS && ar_held[requester].size() != 0)
          ar_held[requester].pop_front();
      end

      // r goes back to the requester named in the id, in arrival order
      if (m_rvalid && m_rready && id_index(m_rid) < REQUESTERS) begin
        r_held[id_index(m_rid)].push_back({m_rid[ID_WIDTH-1:0], m_rdata, m_rresp, m_rlast});
      end

      for (int i = 0; i < REQUESTERS; i++) begin
        if (req_rvalid[i] && req_rready[i]) begin
          a_r_known :
          assert (r_held[i].size() != 0 && r_held[i][0] ==
            {req_rid[i*ID_WIDTH+:ID_WIDTH], req_rdata[i*256+:256], req_rresp[i*2+:2], req_rlast[i]});
          if (r_held[i].size() != 0) r_held[i].pop_front();
        end
        if (req_arvalid[i] && req_arready[i]) begin
          ar_held[i].push_back({
                               req_arid[i*ID_WIDTH+:ID_WIDTH],
                               req_araddr[i*32+:32],
                               req_arlen[i*8+:8],
                               req_arsize[i*3+:3],
                               req_arburst[i*2+:2]
                               });
        end
      end
    end
  end

endmodule

bind chd_axi_rd_arb chd_axi_rd_arb_checker #(
    .REQUESTERS(REQUESTERS),
    .ID_WIDTH  (ID_WIDTH),
    .GATE_READY(GATE_READY)
) u_chd_axi_rd_arb_checker (.*);
