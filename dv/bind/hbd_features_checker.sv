module hbd_features_checker #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6,
    parameter LAT      = 79,
    parameter AGE_W    = 79,
    parameter T_LOG    = 1,
    parameter T_DIVOUT = 63
) (
    input clk,
    input rst_n,
    input mom_valid,
    input [1:0] mom_kind,
    input [TILE_IDX_W-1:0] mom_tile,
    input ft_valid,
    input [1:0] ft_kind,
    input [TILE_IDX_W-1:0] ft_tile,
    input [AGE_W-1:0] age,
    input div_in_valid,
    input [DIV_DEN_W-1:0] div_den,
    input div_out_valid,
    input div_out_sat,
    input log_in_valid,
    input [LOG_IN_W-1:0] log_in_x,
    input log_out_valid,
    input ctrl_in,
    input ctrl_fifo_in_ready,
    input ctrl_pop,
    input ctrl_fifo_out_valid
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"
  `include "hbd_arith.vh"
  /* verilator lint_on UNUSEDPARAM */

  localparam int II = 16;
  localparam int unsigned REPORTED = 10;  // failures printed, the rest only counted

  int unsigned failures = 0;

  wire tile_in = mom_valid && mom_kind == TOK_TILE;
  wire tile_out = ft_valid && ft_kind == TOK_TILE;

  // cycles since the last tile token, saturating
  int unsigned since_in;
  int unsigned since_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_in  <= II;
      since_out <= II;
    end else begin
      since_in  <= tile_in ? 1 : (since_in < II ? since_in + 1 : II);
      since_out <= tile_out ? 1 : (since_out < II ? since_out + 1 : II);
    end
  end

  // EMPTY OPERANDS
  a_div_den_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) div_in_valid |-> div_den != '0)
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_features: division issued with a zero divisor");
  end

  a_log_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n) log_in_valid |-> log_in_x != '0)
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_features: log2 issued with a zero argument");
  end

  // INITIATION INTERVAL
  a_tile_in_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tile_in |-> since_in >= II)
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_features: tile tokens in less than 16 cycles apart");
  end

  a_tile_out_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tile_out |-> since_out >= II)
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_features: tile tokens out less than 16 cycles apart");
  end

  // FIXED LATENCY
  // Reference delay line of every token's kind and tile index.
  logic [LAT-1:0] chk_valid_pipe;
  logic [1:0] chk_kind_pipe[LAT];
  logic [TILE_IDX_W-1:0] chk_tile_pipe[LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chk_valid_pipe <= '0;
    end else begin
      chk_valid_pipe <= {chk_valid_pipe[LAT-2:0], mom_valid};
    end
  end

  always_ff @(posedge clk) begin
    chk_kind_pipe[0] <= mom_kind;
    chk_tile_pipe[0] <= mom_tile;
    for (int i = 1; i < LAT; i++) begin
      chk_kind_pipe[i] <= chk_kind_pipe[i-1];
      chk_tile_pipe[i] <= chk_tile_pipe[i-1];
    end
  end

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ft_valid == chk_valid_pipe[LAT-1])
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_features: ft_valid is not mom_valid delayed by LAT");
  end

  a_kind :
  assert property (@(posedge clk) disable iff (!rst_n) ft_valid |-> ft_kind == chk_kind_pipe[LAT-1])
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_features: token kind changed on its way through");
  end

  a_tile_index :
  assert property (@(posedge clk) disable iff (!rst_n) tile_out |-> ft_tile == chk_tile_pipe[LAT-1])
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_features: tile index changed on its way through");
  end

  // SHARED UNITS
  // A result may only appear inside the result window of a tile in flight.
  a_div_result_window :
  assert property (@(posedge clk) disable iff (!rst_n) div_out_valid |-> |age[T_DIVOUT+:II])
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_features: quotient outside a result window");
  end

  // Every division feature's range fits its format, so the divider never
  // saturates. A saturated quotient means a range proof or a scale is wrong.
  a_div_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) div_out_valid |-> !div_out_sat)
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_features: a division feature saturated");
  end

  a_log_result_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    log_out_valid |-> age[T_LOG+LOG2_LAT] || age[T_LOG+1+LOG2_LAT])
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_features: log2 result outside its slot");
  end

  // CONTROL TOKENS
  a_ctrl_room :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_in |-> ctrl_fifo_in_ready)
  else begin
    failures++;
    if (failures <= REPORTED)
      $error("hbd_features: more control tokens in flight than the FIFO holds");
  end

  a_ctrl_pop :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_pop |-> ctrl_fifo_out_valid)
  else begin
    failures++;
    if (failures <= REPORTED) $error("hbd_features: control token due with the FIFO empty");
  end

endmodule

bind hbd_features hbd_features_checker #(
    .PIXEL_W (PIXEL_W),
    .TILE_MAX(TILE_MAX),
    .LANES   (LANES),
    .TREES   (TREES),
    .DEPTH   (DEPTH),
    .LAT     (FEAT_LAT),
    .AGE_W   (AGE_W),
    .T_LOG   (T_LOG),
    .T_DIVOUT(T_DIVOUT)
) u_hbd_features_checker (
    .clk                (clk),
    .rst_n              (rst_n),
    .mom_valid          (mom_valid),
    .mom_kind           (mom_kind),
    .mom_tile           (mom_tile),
    .ft_valid           (ft_valid),
    .ft_kind            (ft_kind),
    .ft_tile            (ft_tile),
    .age                (age),
    .div_in_valid       (u_shape.div_in_valid),
    .div_den            (u_shape.div_den),
    .div_out_valid      (u_shape.div_out_valid),
    .div_out_sat        (u_shape.div_out_sat),
    .log_in_valid       (u_flux.log_in_valid),
    .log_in_x           (u_flux.log_in_x),
    .log_out_valid      (u_flux.log_out_valid),
    .ctrl_in            (ctrl_in),
    .ctrl_fifo_in_ready (ctrl_fifo_in_ready),
    .ctrl_pop           (ctrl_pop),
    .ctrl_fifo_out_valid(ctrl_fifo_out_valid)
);
