// Leading-zero counter built as a balanced tree of zero flags.
module hbd_lzc #(
    parameter W  = 36,
    parameter CW = 6    // at least $clog2(W)
) (
    input  [ W-1:0] in_x,
    output [CW-1:0] out_count,
    output          out_zero
);

  // The input is padded on the right with zeros to a power of two. A zero
  // input gives out_zero and a count of SPAN - 1.
  localparam integer LEVELS = $clog2(W);
  localparam integer SPAN = 1 << LEVELS;
  localparam integer NODES = 2 * SPAN - 1;

  wire [SPAN-1:0] lzc_pad;
  wire [NODES-1:0] lzc_node_zero;
  wire [NODES*LEVELS-1:0] lzc_node_count;

  generate
    if (SPAN > W) begin : g_pad
      assign lzc_pad = {in_x, {(SPAN - W) {1'b0}}};
    end else begin : g_exact
      assign lzc_pad = in_x;
    end
  endgenerate

  // TREE
  // Node n has children 2n+1 and 2n+2, the leaves are nodes SPAN-1 and up
  // with the MSB first, and every node keeps its count in LEVELS bits.
  genvar n;
  generate
    for (n = 0; n < NODES; n = n + 1) begin : g_node
      if (n >= SPAN - 1) begin : g_leaf
        assign lzc_node_zero[n] = ~lzc_pad[NODES-1-n];
        assign lzc_node_count[n*LEVELS+:LEVELS] = {LEVELS{1'b0}};
      end else begin : g_inner
        localparam integer DEPTH = $clog2(n + 2) - 1;
        localparam integer HALF = SPAN >> (DEPTH + 1);
        wire left_zero = lzc_node_zero[2*n+1];
        wire [LEVELS-1:0] left_count = lzc_node_count[(2*n+1)*LEVELS+:LEVELS];
        wire [LEVELS-1:0] right_count = lzc_node_count[(2*n+2)*LEVELS+:LEVELS];

        assign lzc_node_zero[n] = left_zero & lzc_node_zero[2*n+2];
        assign lzc_node_count[n*LEVELS+:LEVELS] = left_zero ? (HALF[LEVELS-1:0] | right_count)
                                                             : left_count;
      end
    end
  endgenerate

  // OUTPUT
  generate
    if (CW > LEVELS) begin : g_count_wide
      assign out_count = {{(CW - LEVELS) {1'b0}}, lzc_node_count[LEVELS-1:0]};
    end else begin : g_count_exact
      assign out_count = lzc_node_count[LEVELS-1:0];
    end
  endgenerate

  assign out_zero = lzc_node_zero[0];

endmodule
