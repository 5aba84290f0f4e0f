module chd_axi_rd_arb #(
    parameter REQUESTERS = 2,
    parameter ID_WIDTH   = 2,
    // requester readies that face units inside the block need not be low in
    // reset; the master side faces the ports and is always gated
    parameter GATE_READY = 1
) (
    input wire clk,
    input wire rst_n,

    // requester ports
    input  wire [         REQUESTERS-1:0] req_arvalid,
    output wire [         REQUESTERS-1:0] req_arready,
    input  wire [REQUESTERS*ID_WIDTH-1:0] req_arid,
    input  wire [      REQUESTERS*32-1:0] req_araddr,
    input  wire [       REQUESTERS*8-1:0] req_arlen,
    input  wire [       REQUESTERS*3-1:0] req_arsize,
    input  wire [       REQUESTERS*2-1:0] req_arburst,
    output wire [         REQUESTERS-1:0] req_rvalid,
    input  wire [         REQUESTERS-1:0] req_rready,
    output wire [REQUESTERS*ID_WIDTH-1:0] req_rid,
    output wire [     REQUESTERS*256-1:0] req_rdata,
    output wire [       REQUESTERS*2-1:0] req_rresp,
    output wire [         REQUESTERS-1:0] req_rlast,

    // master port
    output wire                                   m_arvalid,
    input  wire                                   m_arready,
    output wire [ID_WIDTH+$clog2(REQUESTERS)-1:0] m_arid,
    output wire [                           31:0] m_araddr,
    output wire [                            7:0] m_arlen,
    output wire [                            2:0] m_arsize,
    output wire [                            1:0] m_arburst,
    input  wire                                   m_rvalid,
    output wire                                   m_rready,
    input  wire [ID_WIDTH+$clog2(REQUESTERS)-1:0] m_rid,
    input  wire [                          255:0] m_rdata,
    input  wire [                            1:0] m_rresp,
    input  wire                                   m_rlast
);

  localparam INDEX_W = $clog2(REQUESTERS);
  localparam SEL_W = (REQUESTERS > 1) ? INDEX_W : 1;
  localparam M_ID_W = ID_WIDTH + INDEX_W;
  localparam ADDR_W = 32;
  localparam DATA_W = 256;
  localparam AR_W = ID_WIDTH + ADDR_W + 8 + 3 + 2;
  localparam M_AR_W = M_ID_W + ADDR_W + 8 + 3 + 2;
  localparam R_W = ID_WIDTH + DATA_W + 2 + 1;
  localparam M_R_W = M_ID_W + DATA_W + 2 + 1;

  // requester side skids
  wire [     REQUESTERS-1:0] ar_valid;
  wire [     REQUESTERS-1:0] ar_ready;
  wire [REQUESTERS*AR_W-1:0] ar_data;
  wire [     REQUESTERS-1:0] r_in_valid;
  wire [     REQUESTERS-1:0] r_in_ready;

  // burst grant
  reg  [          SEL_W-1:0] last_grant;
  reg  [          SEL_W-1:0] grant_index;
  reg                        grant_valid;
  wire                       ar_out_ready;
  wire                       grant = grant_valid & ar_out_ready;

  // r routing
  wire                       r_valid;
  wire [          M_R_W-1:0] r_data;
  wire [          SEL_W-1:0] r_index;
  wire                       r_known;
  wire                       r_ready;

  genvar i;
  generate
    for (i = 0; i < REQUESTERS; i = i + 1) begin : g_requester
      chd_skid #(
          .WIDTH     (AR_W),
          .GATE_READY(GATE_READY)
      ) u_ar_skid (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(req_arvalid[i]),
          .in_ready(req_arready[i]),
          .in_data({
            req_arid[i*ID_WIDTH+:ID_WIDTH],
            req_araddr[i*ADDR_W+:ADDR_W],
            req_arlen[i*8+:8],
            req_arsize[i*3+:3],
            req_arburst[i*2+:2]
          }),
          .out_valid(ar_valid[i]),
          .out_ready(ar_ready[i]),
          .out_data(ar_data[i*AR_W+:AR_W])
      );

      assign ar_ready[i]   = grant & (grant_index == i);

      assign r_in_valid[i] = r_valid & r_known & (r_index == i);

      chd_skid #(
          .WIDTH(R_W)
      ) u_r_skid (
          .clk(clk),
          .rst_n(rst_n),
          .in_valid(r_in_valid[i]),
          .in_ready(r_in_ready[i]),
          .in_data(r_data[R_W-1:0]),
          .out_valid(req_rvalid[i]),
          .out_ready(req_rready[i]),
          .out_data({
            req_rid[i*ID_WIDTH+:ID_WIDTH],
            req_rdata[i*DATA_W+:DATA_W],
            req_rresp[i*2+:2],
            req_rlast[i]
          })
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
      if (ar_valid[candidate[SEL_W-1:0]]) begin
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

  // ar to master
  wire [  AR_W-1:0] ar_granted = ar_data[grant_index*AR_W+:AR_W];
  wire [M_ID_W-1:0] ar_master_id;

  generate
    if (REQUESTERS > 1) begin : g_ar_id
      assign ar_master_id = {grant_index, ar_granted[AR_W-1-:ID_WIDTH]};
    end else begin : g_ar_id_single
      assign ar_master_id = ar_granted[AR_W-1-:ID_WIDTH];
    end
  endgenerate

  chd_skid #(
      .WIDTH(M_AR_W)
  ) u_ar_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (grant),
      .in_ready (ar_out_ready),
      .in_data  ({ar_master_id, ar_granted[AR_W-ID_WIDTH-1:0]}),
      .out_valid(m_arvalid),
      .out_ready(m_arready),
      .out_data ({m_arid, m_araddr, m_arlen, m_arsize, m_arburst})
  );

  // r back to the requester named in the id. The port's ready is held low
  // for a clock after reset by a register, which keeps rst_n off the port.
  reg  master_open;
  wire r_port_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      master_open <= 1'b0;
    end else begin
      master_open <= 1'b1;
    end
  end

  assign m_rready = r_port_ready & master_open;

  chd_skid #(
      .WIDTH     (M_R_W),
      .GATE_READY(0)
  ) u_r_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (m_rvalid & master_open),
      .in_ready (r_port_ready),
      .in_data  ({m_rid, m_rdata, m_rresp, m_rlast}),
      .out_valid(r_valid),
      .out_ready(r_ready),
      .out_data (r_data)
  );

  generate
    if (REQUESTERS > 1) begin : g_r_index
      assign r_index = r_data[M_R_W-1-:INDEX_W];
    end else begin : g_r_index_single
      assign r_index = 1'b0;
    end
  endgenerate

  // a response naming no requester cannot be returned, so it is dropped
  generate
    if (REQUESTERS == (1 << INDEX_W)) begin : g_r_all_known
      assign r_known = 1'b1;
    end else begin : g_r_range
      assign r_known = ({1'b0, r_index} < REQUESTER_COUNT);
    end
  endgenerate

  assign r_ready = r_known ? r_in_ready[r_index] : 1'b1;

endmodule
