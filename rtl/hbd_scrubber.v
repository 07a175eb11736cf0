// Background scrubber for the lane memories of scrubbed model banks.
module hbd_scrubber #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    interval,
    bank0_state,
    bank1_state,
    load_start,
    req_valid,
    req_ready,
    req_write,
    req_level,
    req_group,
    req_mask,
    req_addr,
    req_wdata,
    rsp_valid,
    rsp_rdata,
    ev_corr,
    ev_uncorr,
    uncorr_bank
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"  // shared build definitions, most unused here
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;
  input [23:0] interval;  // cycles between word reads, 0 stops the walk
  input [2:0] bank0_state;
  input [2:0] bank1_state;
  input [1:0] load_start;  // bank enters LOADING at the next edge

  // MAINTENANCE PORT
  output req_valid;
  input req_ready;
  output req_write;
  output [LEVEL_W-1:0] req_level;
  output [GROUP_W-1:0] req_group;
  output [3:0] req_mask;
  output [MEM_AW-1:0] req_addr;
  output [4*CODE_W-1:0] req_wdata;
  input rsp_valid;
  input [CODE_W-1:0] rsp_rdata;

  // EVENTS
  output ev_corr;
  output ev_uncorr;
  output uncorr_bank;

  localparam integer BANK_SLOT_W = 1 + SLOT_W;
  localparam integer LANE_LAST_INT = LANES - 1;
  localparam integer SLOT_LAST_INT = SLOTS - 1;
  localparam integer DEPTH_INT = DEPTH;
  localparam [LANE_W-1:0] LANE_LAST = LANE_LAST_INT[LANE_W-1:0];
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_INT[SLOT_W-1:0];
  localparam [LEVEL_W-1:0] LEVEL_LAST = DEPTH_INT[LEVEL_W-1:0];
  localparam [23:0] ELAPSED_MAX = 24'hFF_FFFF;

  localparam [2:0] S_IDLE = 3'd0;
  localparam [2:0] S_READ = 3'd1;
  localparam [2:0] S_WAIT = 3'd2;
  localparam [2:0] S_CHECK = 3'd3;
  localparam [2:0] S_WRITE = 3'd4;

  function scrubbed;
    input [2:0] state;
    begin
      scrubbed = (state == BANK_READY) || (state == BANK_LIVE) || (state == BANK_RETIRING);
    end
  endfunction

  // WALK POSITION
  // Lane fastest, then slot, node and level, then the other bank.
  reg                walk_bank_q;
  reg  [LEVEL_W-1:0] walk_level_q;
  reg  [  DEPTH-1:0] walk_node_q;
  reg  [  DEPTH-1:0] walk_node_max_q;
  reg  [ SLOT_W-1:0] walk_slot_q;
  reg  [ LANE_W-1:0] walk_lane_q;
  reg  [       23:0] elapsed_q;
  reg  [        2:0] state_q;

  wire [        2:0] walk_bank_state = walk_bank_q ? bank1_state : bank0_state;
  wire               tick = (interval != 24'd0) && (elapsed_q >= interval);
  wire               idle = (state_q == S_IDLE);
  wire               latch = idle && tick && scrubbed(walk_bank_state);
  wire               skip_bank = idle && tick && !scrubbed(walk_bank_state);

  wire               lane_last = (walk_lane_q == LANE_LAST);
  wire               slot_last = (walk_slot_q == SLOT_LAST);
  wire               node_last = (walk_node_q == walk_node_max_q);
  wire               level_last = (walk_level_q == LEVEL_LAST);
  wire               bank_end = lane_last && slot_last && node_last && level_last;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_bank_q     <= 1'b0;
      walk_level_q    <= {LEVEL_W{1'b0}};
      walk_node_q     <= {DEPTH{1'b0}};
      walk_node_max_q <= {DEPTH{1'b0}};
      walk_slot_q     <= {SLOT_W{1'b0}};
      walk_lane_q     <= {LANE_W{1'b0}};
    end else if (skip_bank || (latch && bank_end)) begin
      walk_bank_q     <= !walk_bank_q;
      walk_level_q    <= {LEVEL_W{1'b0}};
      walk_node_q     <= {DEPTH{1'b0}};
      walk_node_max_q <= {DEPTH{1'b0}};
      walk_slot_q     <= {SLOT_W{1'b0}};
      walk_lane_q     <= {LANE_W{1'b0}};
    end else if (latch) begin
      walk_lane_q <= walk_lane_q + 1'b1;
      if (lane_last) begin
        walk_slot_q <= walk_slot_q + 1'b1;
        if (slot_last) begin
          if (node_last) begin
            walk_node_q     <= {DEPTH{1'b0}};
            walk_node_max_q <= {walk_node_max_q[DEPTH-2:0], 1'b1};
            walk_level_q    <= walk_level_q + 1'b1;
          end else begin
            walk_node_q <= walk_node_q + 1'b1;
          end
        end
      end
    end
  end

  // WORD INTERVAL
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      elapsed_q <= 24'd0;
    end else if (latch) begin
      elapsed_q <= 24'd1;
    end else if (elapsed_q != ELAPSED_MAX) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  // CURRENT WORD
  reg op_bank_q;
  reg [LEVEL_W-1:0] op_level_q;
  reg [LANE_W-1:0] op_lane_q;
  reg [MEM_AW-1:0] op_addr_q;
  reg drop_q;
  reg [CODE_W-1:0] rsp_q;
  reg [CODE_W-1:0] fixed_q;

  wire [MEM_AW-1:0] walk_bank_slot = {{(MEM_AW - BANK_SLOT_W) {1'b0}}, walk_bank_q, walk_slot_q};
  wire [ MEM_AW-1:0] walk_addr = (walk_bank_slot << walk_level_q)
      | {{(MEM_AW - DEPTH) {1'b0}}, walk_node_q};

  // A load that starts into the word's bank cancels the rest of the
  // read-modify-write, from the cycle of the load start on, so the loader
  // owns the bank from its first cycle. So does a bank that stops being
  // scrubbed, because it retired or lost its model.
  wire [2:0] op_bank_state = op_bank_q ? bank1_state : bank0_state;
  wire drop_now = drop_q || load_start[op_bank_q] || !scrubbed(op_bank_state);

  always @(posedge clk) begin
    if (latch) begin
      op_bank_q  <= walk_bank_q;
      op_level_q <= walk_level_q;
      op_lane_q  <= walk_lane_q;
      op_addr_q  <= walk_addr;
    end
  end

  // DECODE AND RE-ENCODE
  wire [DATA_W-1:0] dec_data;
  wire              dec_single;
  wire              dec_double;
  wire [CODE_W-1:0] enc_code;

  hbd_secded_dec u_dec (
      .in_code   (rsp_q),
      .out_data  (dec_data),
      .out_single(dec_single),
      .out_double(dec_double)
  );

  hbd_secded_enc u_enc (
      .in_data (dec_data),
      .out_code(enc_code)
  );

  always @(posedge clk) begin
    if (state_q == S_WAIT && rsp_valid) begin
      rsp_q <= rsp_rdata;
    end
    if (state_q == S_CHECK) begin
      fixed_q <= enc_code;
    end
  end

  // READ-MODIFY-WRITE SEQUENCE
  reg  ev_corr_q;
  reg  ev_uncorr_q;
  wire check_keep = (state_q == S_CHECK) && !drop_now;
  wire write_made = (state_q == S_WRITE) && !drop_now && req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q     <= S_IDLE;
      drop_q      <= 1'b0;
      ev_corr_q   <= 1'b0;
      ev_uncorr_q <= 1'b0;
    end else begin
      ev_corr_q   <= write_made;
      ev_uncorr_q <= check_keep && dec_double;
      if (latch) begin
        drop_q <= load_start[walk_bank_q];
      end else if (!idle) begin
        drop_q <= drop_now;
      end
      case (state_q)
        S_IDLE: begin
          if (latch) begin
            state_q <= S_READ;
          end
        end
        S_READ: begin
          if (drop_now) begin
            state_q <= S_IDLE;
          end else if (req_ready) begin
            state_q <= S_WAIT;
          end
        end
        S_WAIT: begin
          if (rsp_valid) begin
            state_q <= S_CHECK;
          end
        end
        S_CHECK: begin
          state_q <= (check_keep && dec_single) ? S_WRITE : S_IDLE;
        end
        S_WRITE: begin
          if (drop_now || req_ready) begin
            state_q <= S_IDLE;
          end
        end
        default: state_q <= S_IDLE;
      endcase
    end
  end

  // OUTPUTS
  generate
    if (GROUPS > 1) begin : g_group
      assign req_group = op_lane_q[LANE_W-1:2];
    end else begin : g_one_group
      assign req_group = {GROUP_W{1'b0}};
    end
  endgenerate

  assign req_valid   = ((state_q == S_READ) || (state_q == S_WRITE)) && !drop_now;
  assign req_write   = (state_q == S_WRITE);
  assign req_level   = op_level_q;
  assign req_mask    = 4'b0001 << op_lane_q[1:0];
  assign req_addr    = op_addr_q;
  assign req_wdata   = {4{fixed_q}};
  assign ev_corr     = ev_corr_q;
  assign ev_uncorr   = ev_uncorr_q;
  assign uncorr_bank = op_bank_q;

endmodule
