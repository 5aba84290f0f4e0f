module chd_axi_wr_arb #(
    parameter REQUESTERS = 2,
    parameter ID_WIDTH   = 2,
    // requester readies that face units inside the block need not be low in
    // reset; the master side faces the ports and is always gated
    parameter GATE_READY = 1
) (
    input wire clk,
    input wire rst_n,

    // requester ports
    input  wire [         REQUESTERS-1:0] req_awvalid,
    output wire [         REQUESTERS-1:0] req_awready,
    input  wire [REQUESTERS*ID_WIDTH-1:0] req_awid,
    input  wire [      REQUESTERS*32-1:0] req_awaddr,
    input  wire [       REQUESTERS*8-1:0] req_awlen,
    input  wire [       REQUESTERS*3-1:0] req_awsize,
    input  wire [       REQUESTERS*2-1:0] req_awburst,
    input  wire [         REQUESTERS-1:0] req_wvalid,
    output wire [         REQUESTERS-1:0] req_wready,
    input  wire [     REQUESTERS*256-1:0] req_wdata,
    input  wire [      REQUESTERS*32-1:0] req_wstrb,
    input  wire [         REQUESTERS-1:0] req_wlast,
    output wire [         REQUESTERS-1:0] req_bvalid,
    input  wire [         REQUESTERS-1:0] req_bready,
    output wire [REQUESTERS*ID_WIDTH-1:0] req_bid,
    output wire [       REQUESTERS*2-1:0] req_bresp,

    // master port
    output wire                                   m_awvalid,
    input  wire                                   m_awready,
    output wire [ID_WIDTH+$clog2(REQUESTERS)-1:0] m_awid,
    output wire [                           31:0] m_awaddr,
    output wire [                            7:0] m_awlen,
    output wire [                            2:0] m_awsize,
    output wire [                            1:0] m_awburst,
    output wire                                   m_wvalid,
    input  wire                                   m_wready,
    output wire [                          255:0] m_wdata,
    output wire [                           31:0] m_wstrb,
    output wire                                   m_wlast,
    input  wire                                   m_bvalid,
    output wire                                   m_bready,
    input  wire [ID_WIDTH+$clog2(REQUESTERS)-1:0] m_bid,
    input  wire [                            1:0] m_bresp
);

  localparam INDEX_W = $clog2(REQUESTERS);
  localparam SEL_W = (REQUESTERS > 1) ? INDEX_W : 1;
  localparam M_ID_W = ID_WIDTH + INDEX_W;
  localparam ADDR_W = 32;
  localparam DATA_W = 256;
  localparam STRB_W = 32;
  localparam AW_W = ID_WIDTH + ADDR_W + 8 + 3 + 2;
  localparam M_AW_W = M_ID_W + ADDR_W + 8 + 3 + 2;
  localparam W_W = DATA_W + STRB_W + 1;
  localparam B_W = ID_WIDTH + 2;
  localparam M_B_W = M_ID_W + 2;

  // grant order of bursts whose W beats are still to be forwarded
  localparam ORDER_DEPTH = 8;
  localparam CREDIT_W = $clog2(ORDER_DEPTH) + 1;

  // requester side skids
  wire [       REQUESTERS-1:0] aw_valid;
  wire [       REQUESTERS-1:0] aw_ready;
  wire [  REQUESTERS*AW_W-1:0] aw_data;
  wire [       REQUESTERS-1:0] w_in_ready;
  wire [       REQUESTERS-1:0] w_valid;
  wire [       REQUESTERS-1:0] w_ready;
  wire [   REQUESTERS*W_W-1:0] w_data;
  wire [       REQUESTERS-1:0] b_in_valid;
  wire [       REQUESTERS-1:0] b_in_ready;

  // burst grant
  reg  [            SEL_W-1:0] last_grant;
  reg  [            SEL_W-1:0] grant_index;
  reg                          grant_valid;
  wire                         aw_out_ready;
  wire                         order_push_ready;
  wire                         grant = grant_valid & aw_out_ready & order_push_ready;

  // w forwarding
  wire                         order_valid;
  wire [            SEL_W-1:0] order_index;
  wire                         w_out_ready;
  wire [              W_W-1:0] w_head;
  wire                         w_head_valid;
  wire                         w_forward;
  wire                         w_burst_forwarded = w_forward & w_head[0];
  /* verilator lint_off UNUSEDSIGNAL */
  // the order queue only needs its own push_ready
  wire [$clog2(ORDER_DEPTH):0] order_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // b routing
  wire                         b_valid;
  wire [            M_B_W-1:0] b_data;
  wire [            SEL_W-1:0] b_index;
  wire                         b_known;
  wire                         b_ready;

  genvar i;
  generate
    for (i = 0; i < REQUESTERS; i = i + 1) begin : g_requester
      reg  [CREDIT_W-1:0] w_credit;
      wire                w_accept = req_wvalid[i] & req_wready[i];
      wire                w_close = w_accept & req_wlast[i];
      wire                w_open = grant & (grant_index == i);

      chd_skid #(
          .WIDTH     (AW_W),
          .GATE_READY(GATE_READY)
      ) u_aw_skid (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(req_awvalid[i]),
          .in_ready(req_awready[i]),
          .in_data({
            req_awid[i*ID_WIDTH+:ID_WIDTH],
            req_awaddr[i*ADDR_W+:ADDR_W],
            req_awlen[i*8+:8],
            req_awsize[i*3+:3],
            req_awburst[i*2+:2]
          }),
          .out_valid(aw_valid[i]),
          .out_ready(aw_ready[i]),
          .out_data(aw_data[i*AW_W+:AW_W])
      );

      assign aw_ready[i] = grant & (grant_index == i);

      // a requester's W beats are only taken once one of its bursts is granted
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          w_credit <= {CREDIT_W{1'b0}};
        end else if (w_open != w_close) begin
          w_credit <= w_open ? w_credit + 1'b1 : w_credit - 1'b1;
        end
      end

      assign req_wready[i] = w_in_ready[i] & (w_credit != 0);

      chd_skid #(
          .WIDTH     (W_W),
          .GATE_READY(GATE_READY)
      ) u_w_skid (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (req_wvalid[i] & (w_credit != 0)),
          .in_ready (w_in_ready[i]),
          .in_data  ({req_wdata[i*DATA_W+:DATA_W], req_wstrb[i*STRB_W+:STRB_W], req_wlast[i]}),
          .out_valid(w_valid[i]),
          .out_ready(w_ready[i]),
          .out_data (w_data[i*W_W+:W_W])
      );

      assign w_ready[i]    = w_forward & (order_index == i);

      assign b_in_valid[i] = b_valid & b_known & (b_index == i);

      chd_skid #(
          .WIDTH(B_W)
      ) u_b_skid (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (b_in_valid[i]),
          .in_ready (b_in_ready[i]),
          .in_data  ({b_data[2+:ID_WIDTH], b_data[1:0]}),
          .out_valid(req_bvalid[i]),
          .out_ready(req_bready[i]),
          .out_data ({req_bid[i*ID_WIDTH+:ID_WIDTH], req_bresp[i*2+:2]})
      );
    end
  endgenerate

  // round robin from the requester after the last grant
  localparam [SEL_W:0] REQUESTER_COUNT = REQUESTERS[SEL_W:0];
  integer offset;
  reg [SEL_W:0] candidate;
  always @(*) begin
    grant_valid = 1'b0;
    grant_index = {SEL_W{1'b0}};
    for (offset = REQUESTERS; offset > 0; offset = offset - 1) begin
      candidate = {1'b0, last_grant} + offset[SEL_W:0];
      if (candidate >= REQUESTER_COUNT) begin
        candidate = candidate - REQUESTER_COUNT;
      end
      if (aw_valid[candidate[SEL_W-1:0]]) begin
        grant_valid = 1'b1;
        grant_index = candidate[SEL_W-1:0];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_grant <= {SEL_W{1'b0}};
    end else if (grant) begin
      last_grant <= grant_index;
    end
  end

  // aw to master
  wire [  AW_W-1:0] aw_granted = aw_data[grant_index*AW_W+:AW_W];
  wire [M_ID_W-1:0] aw_master_id;

  generate
    if (REQUESTERS > 1) begin : g_aw_id
      assign aw_master_id = {grant_index, aw_granted[AW_W-1-:ID_WIDTH]};
    end else begin : g_aw_id_single
      assign aw_master_id = aw_granted[AW_W-1-:ID_WIDTH];
    end
  endgenerate

  chd_skid #(
      .WIDTH(M_AW_W)
  ) u_aw_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant),
      .in_ready (aw_out_ready),
      .in_data  ({aw_master_id, aw_granted[AW_W-ID_WIDTH-1:0]}),
      .out_valid(m_awvalid),
      .out_ready(m_awready),
      .out_data ({m_awid, m_awaddr, m_awlen, m_awsize, m_awburst})
  );

  chd_fifo #(
      .WIDTH(SEL_W),
      .DEPTH(ORDER_DEPTH)
  ) u_order (
      .clk       (clk),
      .rst_n     (rst_n),
      .flush     (1'b0),
      .push_valid(grant),
      .push_ready(order_push_ready),
      .push_data (grant_index),
      .pop_valid (order_valid),
      .pop_ready (w_burst_forwarded),
      .pop_data  (order_index),
      .level     (order_level)
  );

  // w to master in grant order. The beats do not wait for the AW handshake,
  // because a slave may hold AWREADY until it sees WVALID.
  assign w_head = w_data[order_index*W_W+:W_W];
  assign w_head_valid = order_valid & w_valid[order_index];
  assign w_forward = w_head_valid & w_out_ready;

  chd_skid #(
      .WIDTH(W_W)
  ) u_w_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (w_head_valid),
      .in_ready (w_out_ready),
      .in_data  (w_head),
      .out_valid(m_wvalid),
      .out_ready(m_wready),
      .out_data ({m_wdata, m_wstrb, m_wlast})
  );

  // b back to the requester named in the id. The port's ready is held low
  // for a clock after reset by a register, which keeps rst_n off the port.
  reg  master_open;
  wire b_port_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      master_open <= 1'b0;
    end else begin
      master_open <= 1'b1;
    end
  end

  assign m_bready = b_port_ready & master_open;

  chd_skid #(
      .WIDTH     (M_B_W),
      .GATE_READY(0)
  ) u_b_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_bvalid & master_open),
      .in_ready (b_port_ready),
      .in_data  ({m_bid, m_bresp}),
      .out_valid(b_valid),
      .out_ready(b_ready),
      .out_data (b_data)
  );

  generate
    if (REQUESTERS > 1) begin : g_b_index
      assign b_index = b_data[M_B_W-1-:INDEX_W];
    end else begin : g_b_index_single
      assign b_index = 1'b0;
    end
  endgenerate

  // a response naming no requester cannot be returned, so it is dropped
  generate
    if (REQUESTERS == (1 << INDEX_W)) begin : g_b_all_known
      assign b_known = 1'b1;
    end else begin : g_b_range
      assign b_known = ({1'b0, b_index} < REQUESTER_COUNT);
    end
  endgenerate
  assign b_ready = b_known ? b_in_ready[b_index] : 1'b1;

endmodule
