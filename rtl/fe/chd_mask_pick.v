module chd_mask_pick #(
    parameter WIDTH = 64
) (
    input  wire [        WIDTH-1:0] request,
    output wire                     found,
    output wire [$clog2(WIDTH)-1:0] index
);

  // lowest set bit by a balanced tree of two-way choices
  localparam LEVELS = $clog2(WIDTH);
  localparam NODES = 2 * WIDTH - 1;

  wire [NODES-1:0] node_found;
  wire [NODES*LEVELS-1:0] node_index;

  genvar n;
  generate
    for (n = 0; n < WIDTH; n = n + 1) begin : g_leaf
      localparam [LEVELS-1:0] LEAF = n;
      assign node_found[WIDTH-1+n] = request[n];
      assign node_index[(WIDTH-1+n)*LEVELS+:LEVELS] = LEAF;
    end
    for (n = 0; n < WIDTH - 1; n = n + 1) begin : g_node
      wire low_found = node_found[2*n+1];
      assign node_found[n] = low_found | node_found[2*n+2];
      assign node_index[n*LEVELS+:LEVELS] = low_found ? node_index[(2*n+1)*LEVELS+:LEVELS] :
          node_index[(2*n+2)*LEVELS+:LEVELS];
    end
  endgenerate

  assign found = node_found[0];
  assign index = node_index[0+:LEVELS];

endmodule
