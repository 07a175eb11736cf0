// Spacing rules of a token stream, assumed on one side of a unit and asserted on the other.
module hbd_stream_rules_formal #(
    parameter TILE_GAP = 16,
    parameter CTRL_GAP = 79
) (
    clk,
    rst_n,
    valid,
    tile,
    ok,
    consistent,
    since_tile,
    since_ctrl,
    since_ctrl2,
    ctrls
);

  localparam integer GAP_W = 7;
  localparam [GAP_W-1:0] GAP_TOP = {GAP_W{1'b1}};
  localparam [GAP_W-1:0] TILE_GAP_C = TILE_GAP[GAP_W-1:0];
  localparam [GAP_W-1:0] CTRL_GAP_C = CTRL_GAP[GAP_W-1:0];

  input clk;
  input rst_n;
  input valid;
  input tile;  // the token is a tile, otherwise SOF or EOF
  output ok;  // the token of this cycle keeps the rules
  output consistent;  // the counters agree with each other
  output [GAP_W-1:0] since_tile;
  output [GAP_W-1:0] since_ctrl;
  output [GAP_W-1:0] since_ctrl2;  // since the control token before the last
  output [1:0] ctrls;  // control tokens since the last tile, saturating

  // COUNTERS
  // Each saturates, and all start saturated, as after a long idle time.
  reg [GAP_W-1:0] since_tile_q;
  reg [GAP_W-1:0] since_ctrl_q;
  reg [GAP_W-1:0] since_ctrl2_q;
  reg [1:0] ctrls_q;

  wire tile_in = valid && tile;
  wire ctrl_in = valid && !tile;

  function automatic [GAP_W-1:0] step(input [GAP_W-1:0] value);
    step = (value == GAP_TOP) ? value : value + 1'b1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_tile_q  <= GAP_TOP;
      since_ctrl_q  <= GAP_TOP;
      since_ctrl2_q <= GAP_TOP;
      ctrls_q       <= 2'd0;
    end else begin
      since_tile_q <= tile_in ? {{(GAP_W - 1) {1'b0}}, 1'b1} : step(since_tile_q);
      if (ctrl_in) begin
        since_ctrl_q  <= {{(GAP_W - 1) {1'b0}}, 1'b1};
        since_ctrl2_q <= step(since_ctrl_q);
      end else begin
        since_ctrl_q  <= step(since_ctrl_q);
        since_ctrl2_q <= step(since_ctrl2_q);
      end
      if (tile_in) begin
        ctrls_q <= 2'd0;
      end else if (ctrl_in && ctrls_q != 2'd3) begin
        ctrls_q <= ctrls_q + 2'd1;
      end
    end
  end

  // RULES
  // Tiles are at least TILE_GAP cycles apart, and each control token between
  // two tiles adds a cycle to their gap. Any three consecutive control
  // tokens span at least CTRL_GAP cycles.
  wire [GAP_W-1:0] tile_gap = TILE_GAP_C + {{(GAP_W - 2) {1'b0}}, ctrls_q};

  assign ok = !valid || (tile ? since_tile_q >= tile_gap : since_ctrl2_q >= CTRL_GAP_C);

  // The control tokens counted since the last tile came after it, and a
  // third one only CTRL_GAP cycles after the first.
  assign consistent = (since_tile_q != 0) && (since_ctrl_q != 0)
      && (since_ctrl_q < since_ctrl2_q || since_ctrl2_q == GAP_TOP)
      && (ctrls_q == 2'd0 || since_ctrl_q < since_tile_q || since_tile_q == GAP_TOP)
      && (ctrls_q < 2'd2 || since_ctrl2_q < since_tile_q || since_tile_q == GAP_TOP)
      && (ctrls_q != 2'd3 || since_tile_q > CTRL_GAP_C);

  assign since_tile  = since_tile_q;
  assign since_ctrl  = since_ctrl_q;
  assign since_ctrl2 = since_ctrl2_q;
  assign ctrls       = ctrls_q;

endmodule
