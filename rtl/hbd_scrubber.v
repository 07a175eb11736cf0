// Pipelined background scrubber for the lane memories of scrubbed model banks.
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
    load_cmd,
    load_start,
    req_valid,
    req_ready,
    req_write,
    req_level,
    req_group,
    req_mask,
    req_addr,
    req_wdata,
    port_take,
    port_done,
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
  input load_cmd;  // CTRL.LOAD, whichever bank it starts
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
  input port_take;  // the port took a request, from any client
  input port_done;  // the oldest request taken reached the memories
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

  // Read-modify-writes open at once. The port's read latency is at least 5
  // cycles and a word stays open 6 cycles after its read, so 8 keeps one
  // read a cycle going with a cycle to spare.
  localparam integer OPS = 8;
  localparam integer OPS_W = 4;  // open count, 0 to OPS
  localparam integer PTR_W = $clog2(OPS);  // queue slot
  localparam integer OPS_LAST_INT = OPS - 1;
  localparam [OPS_W-1:0] OPS_FULL = OPS[OPS_W-1:0];
  localparam [PTR_W-1:0] OPS_LAST = OPS_LAST_INT[PTR_W-1:0];

  // Word tag: {bank, level, lane, address}
  localparam integer TAG_ADDR_LSB = 0;
  localparam integer TAG_LANE_LSB = TAG_ADDR_LSB + MEM_AW;
  localparam integer TAG_LEVEL_LSB = TAG_LANE_LSB + LANE_W;
  localparam integer TAG_BANK = TAG_LEVEL_LSB + LEVEL_W;
  localparam integer TAG_W = TAG_BANK + 1;

  function scrubbed;
    input [2:0] state;
    begin
      scrubbed = (state == BANK_READY) || (state == BANK_LIVE) || (state == BANK_RETIRING);
    end
  endfunction

  // BANK CANCEL
  // A bank that is not scrubbed cancels every open word of that bank, so the
  // loader owns a bank from its first cycle. The load start itself comes late
  // in its cycle, behind the start-of-frame swap, so it is registered. No
  // request is made in a cycle with a load command, and a find in a bank that
  // starts loading in the cycle of the find is not reported.
  wire [1:0] bank_scrubbed;
  wire [1:0] cancel;
  reg  [1:0] load_start_q;

  assign bank_scrubbed[0] = scrubbed(bank0_state);
  assign bank_scrubbed[1] = scrubbed(bank1_state);
  assign cancel = ~bank_scrubbed;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_start_q <= 2'b00;
    end else begin
      load_start_q <= load_start;
    end
  end

  // WALK POSITION
  // Lane fastest, then slot, node and level, then the other bank.
  reg walk_bank_q;
  reg [LEVEL_W-1:0] walk_level_q;
  reg [DEPTH-1:0] walk_node_q;
  reg [DEPTH-1:0] walk_node_max_q;
  reg [SLOT_W-1:0] walk_slot_q;
  reg [LANE_W-1:0] walk_lane_q;
  reg [23:0] elapsed_q;

  wire lane_last = (walk_lane_q == LANE_LAST);
  wire slot_last = (walk_slot_q == SLOT_LAST);
  wire node_last = (walk_node_q == walk_node_max_q);
  wire level_last = (walk_level_q == LEVEL_LAST);
  wire bank_end = lane_last && slot_last && node_last && level_last;
  wire walk_skip = !bank_scrubbed[walk_bank_q];
  wire other_scrubbed = bank_scrubbed[!walk_bank_q];

  wire [MEM_AW-1:0] walk_bank_slot = {{(MEM_AW - BANK_SLOT_W) {1'b0}}, walk_bank_q, walk_slot_q};
  wire [ MEM_AW-1:0] walk_addr = (walk_bank_slot << walk_level_q)
      | {{(MEM_AW - DEPTH) {1'b0}}, walk_node_q};
  wire [TAG_W-1:0] walk_tag = {walk_bank_q, walk_level_q, walk_lane_q, walk_addr};

  // REQUEST CHOICE
  // A waiting rewrite goes ahead of the next read. open_q counts words from
  // their read until they are found clean, reported or rewritten, and it
  // bounds both queues below.
  reg [OPS_W-1:0] open_q;
  wire rewrite_wait;
  wire rewrite_sel;
  wire due = (interval != 24'd0) && (elapsed_q >= interval);
  wire read_sel = due && !load_cmd && !cancel[walk_bank_q] && (open_q != OPS_FULL) && !rewrite_wait;
  wire read_go = read_sel && req_ready;
  wire rewrite_go = rewrite_sel && req_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_bank_q     <= 1'b0;
      walk_level_q    <= {LEVEL_W{1'b0}};
      walk_node_q     <= {DEPTH{1'b0}};
      walk_node_max_q <= {DEPTH{1'b0}};
      walk_slot_q     <= {SLOT_W{1'b0}};
      walk_lane_q     <= {LANE_W{1'b0}};
    end else if (walk_skip || (read_go && bank_end)) begin
      walk_bank_q     <= walk_skip ? !walk_bank_q : (walk_bank_q ^ other_scrubbed);
      walk_level_q    <= {LEVEL_W{1'b0}};
      walk_node_q     <= {DEPTH{1'b0}};
      walk_node_max_q <= {DEPTH{1'b0}};
      walk_slot_q     <= {SLOT_W{1'b0}};
      walk_lane_q     <= {LANE_W{1'b0}};
    end else if (read_go) begin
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
    end else if (read_go) begin
      elapsed_q <= 24'd1;
    end else if (elapsed_q != ELAPSED_MAX) begin
      elapsed_q <= elapsed_q + 1'b1;
    end
  end

  // READS IN FLIGHT
  // Responses come back in request order, one per read.
  reg  [    PTR_W-1:0] fl_head_q;
  reg  [    PTR_W-1:0] fl_tail_q;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      OPS-1:0] fl_valid;  // read by the bound checker
  /* verilator lint_on UNUSEDSIGNAL */
  wire [      OPS-1:0] fl_drop;
  wire [OPS*TAG_W-1:0] fl_tags;

  wire [    PTR_W-1:0] fl_head_next = (fl_head_q == OPS_LAST) ? {PTR_W{1'b0}} : fl_head_q + 1'b1;
  wire [    PTR_W-1:0] fl_tail_next = (fl_tail_q == OPS_LAST) ? {PTR_W{1'b0}} : fl_tail_q + 1'b1;
  wire [    TAG_W-1:0] fl_head_tag = fl_tags[fl_head_q*TAG_W+:TAG_W];

  genvar slot;
  generate
    for (slot = 0; slot < OPS; slot = slot + 1) begin : g_flight
      localparam [PTR_W-1:0] SLOT_ID = slot;
      reg              valid_q;
      reg              drop_q;
      reg  [TAG_W-1:0] tag_q;

      wire             push = read_go && (fl_tail_q == SLOT_ID);
      wire             pop = rsp_valid && (fl_head_q == SLOT_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          drop_q  <= 1'b0;
        end else if (push) begin
          valid_q <= 1'b1;
          drop_q  <= 1'b0;
        end else begin
          if (pop) begin
            valid_q <= 1'b0;
          end
          if (cancel[tag_q[TAG_BANK]]) begin
            drop_q <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (push) begin
          tag_q <= walk_tag;
        end
      end

      assign fl_valid[slot] = valid_q;
      assign fl_drop[slot] = drop_q;
      assign fl_tags[slot*TAG_W+:TAG_W] = tag_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fl_head_q <= {PTR_W{1'b0}};
      fl_tail_q <= {PTR_W{1'b0}};
    end else begin
      if (read_go) begin
        fl_tail_q <= fl_tail_next;
      end
      if (rsp_valid) begin
        fl_head_q <= fl_head_next;
      end
    end
  end

  // CHECK STAGE
  reg              ck_valid_q;
  reg              ck_drop_q;
  reg [ TAG_W-1:0] ck_tag_q;
  reg [CODE_W-1:0] ck_code_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ck_valid_q <= 1'b0;
    end else begin
      ck_valid_q <= rsp_valid;
    end
  end

  always @(posedge clk) begin
    if (rsp_valid) begin
      ck_drop_q <= fl_drop[fl_head_q] || cancel[fl_head_tag[TAG_BANK]];
      ck_tag_q  <= fl_head_tag;
      ck_code_q <= rsp_rdata;
    end
  end

  wire [DATA_W-1:0] dec_data;
  wire              dec_single;
  wire              dec_double;
  wire [CODE_W-1:0] enc_code;

  hbd_secded_dec u_dec (
      .in_code   (ck_code_q),
      .out_data  (dec_data),
      .out_single(dec_single),
      .out_double(dec_double)
  );

  hbd_secded_enc u_enc (
      .in_data (dec_data),
      .out_code(enc_code)
  );

  wire                  ck_keep = ck_valid_q && !ck_drop_q && !cancel[ck_tag_q[TAG_BANK]];
  wire                  ck_fix = ck_keep && dec_single;
  wire                  ck_bad = ck_keep && dec_double;
  wire                  ck_done = ck_valid_q && !ck_fix;

  // REWRITE QUEUE
  reg  [     PTR_W-1:0] rw_head_q;
  reg  [     PTR_W-1:0] rw_tail_q;
  wire [       OPS-1:0] rw_valid;
  wire [       OPS-1:0] rw_held;
  wire [       OPS-1:0] rw_live;
  wire [ OPS*TAG_W-1:0] rw_tags;
  wire [OPS*CODE_W-1:0] rw_codes;

  wire [     PTR_W-1:0] rw_head_next = (rw_head_q == OPS_LAST) ? {PTR_W{1'b0}} : rw_head_q + 1'b1;
  wire [     PTR_W-1:0] rw_tail_next = (rw_tail_q == OPS_LAST) ? {PTR_W{1'b0}} : rw_tail_q + 1'b1;
  wire [     TAG_W-1:0] rw_head_tag = rw_tags[rw_head_q*TAG_W+:TAG_W];
  wire [    CODE_W-1:0] rw_head_code = rw_codes[rw_head_q*CODE_W+:CODE_W];
  wire                  rw_head_dead = rw_valid[rw_head_q] && !rw_live[rw_head_q];
  wire                  rw_pop = rewrite_go || rw_head_dead;

  assign rewrite_wait = |rw_live;
  assign rewrite_sel  = rw_live[rw_head_q] && !load_cmd;

  generate
    for (slot = 0; slot < OPS; slot = slot + 1) begin : g_rewrite
      localparam [PTR_W-1:0] SLOT_ID = slot;
      reg               valid_q;
      reg               drop_q;
      reg  [ TAG_W-1:0] tag_q;
      reg  [CODE_W-1:0] code_q;

      wire              push = ck_fix && (rw_tail_q == SLOT_ID);
      wire              pop = rw_pop && (rw_head_q == SLOT_ID);

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          valid_q <= 1'b0;
          drop_q  <= 1'b0;
        end else if (push) begin
          valid_q <= 1'b1;
          drop_q  <= 1'b0;
        end else begin
          if (pop) begin
            valid_q <= 1'b0;
          end
          if (cancel[tag_q[TAG_BANK]]) begin
            drop_q <= 1'b1;
          end
        end
      end

      always @(posedge clk) begin
        if (push) begin
          tag_q  <= ck_tag_q;
          code_q <= enc_code;
        end
      end

      assign rw_valid[slot] = valid_q;
      assign rw_held[slot] = valid_q && !drop_q;
      assign rw_live[slot] = rw_held[slot] && !cancel[tag_q[TAG_BANK]];
      assign rw_tags[slot*TAG_W+:TAG_W] = tag_q;
      assign rw_codes[slot*CODE_W+:CODE_W] = code_q;
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rw_head_q <= {PTR_W{1'b0}};
      rw_tail_q <= {PTR_W{1'b0}};
    end else begin
      if (ck_fix) begin
        rw_tail_q <= rw_tail_next;
      end
      if (rw_pop) begin
        rw_head_q <= rw_head_next;
      end
    end
  end

  // OPEN WORDS
  wire [OPS_W-1:0] open_inc = {{(OPS_W - 1) {1'b0}}, read_go};
  wire [OPS_W-1:0] open_dec = {{(OPS_W - 1) {1'b0}}, ck_done} + {{(OPS_W - 1) {1'b0}}, rw_pop};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= {OPS_W{1'b0}};
    end else begin
      open_q <= open_q + open_inc - open_dec;
    end
  end

  // PORT QUEUE
  // The scorer can hold a taken rewrite behind lane reads for a long time,
  // so a correction is counted when the memory write is made. Each request
  // in the scorer's queue keeps a rewrite flag and its bank here, oldest
  // first.
  localparam integer PORT_DEPTH = 3;
  localparam integer PORT_W = 2;

  reg     [    PORT_W-1:0] port_count_q;
  reg     [PORT_DEPTH-1:0] port_rewrite_q;
  reg     [PORT_DEPTH-1:0] port_bank_q;
  reg     [PORT_DEPTH-1:0] port_rewrite_next;
  reg     [PORT_DEPTH-1:0] port_bank_next;
  wire    [    PORT_W-1:0] port_left = port_count_q - {{(PORT_W - 1) {1'b0}}, port_done};
  wire                     made_rewrite = port_done && port_rewrite_q[0];
  wire                     made_bank = port_bank_q[0];
  integer                  entry;

  always @(*) begin
    port_rewrite_next = port_done ? {1'b0, port_rewrite_q[PORT_DEPTH-1:1]} : port_rewrite_q;
    port_bank_next    = port_done ? {1'b0, port_bank_q[PORT_DEPTH-1:1]} : port_bank_q;
    for (entry = 0; entry < PORT_DEPTH; entry = entry + 1) begin
      if (port_take && port_left == entry[PORT_W-1:0]) begin
        port_rewrite_next[entry] = rewrite_go;
        port_bank_next[entry]    = rw_head_tag[TAG_BANK];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_count_q   <= {PORT_W{1'b0}};
      port_rewrite_q <= {PORT_DEPTH{1'b0}};
      port_bank_q    <= {PORT_DEPTH{1'b0}};
    end else begin
      port_count_q   <= port_left + {{(PORT_W - 1) {1'b0}}, port_take};
      port_rewrite_q <= port_rewrite_next;
      port_bank_q    <= port_bank_next;
    end
  end

  // EVENTS
  // A rewrite made in a bank that has started loading or is no longer
  // scrubbed still reaches the memory, ahead of every loader write, so it
  // only goes uncounted. A load start in the cycle of the write is seen one
  // cycle later through the registered load start.
  reg ev_corr_q;
  reg corr_bank_q;
  reg ev_uncorr_q;
  reg uncorr_bank_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ev_corr_q     <= 1'b0;
      corr_bank_q   <= 1'b0;
      ev_uncorr_q   <= 1'b0;
      uncorr_bank_q <= 1'b0;
    end else begin
      ev_corr_q   <= made_rewrite && bank_scrubbed[made_bank];
      ev_uncorr_q <= ck_bad;
      if (made_rewrite) begin
        corr_bank_q <= made_bank;
      end
      if (ck_bad) begin
        uncorr_bank_q <= ck_tag_q[TAG_BANK];
      end
    end
  end

  // OUTPUTS
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ TAG_W-1:0] req_tag = rewrite_sel ? rw_head_tag : walk_tag;  // bank bit is in the address
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LANE_W-1:0] req_lane = req_tag[TAG_LANE_LSB+:LANE_W];

  generate
    if (GROUPS > 1) begin : g_group
      assign req_group = req_lane[LANE_W-1:2];
    end else begin : g_one_group
      assign req_group = {GROUP_W{1'b0}};
    end
  endgenerate

  assign req_valid   = rewrite_sel || read_sel;
  assign req_write   = rewrite_sel;
  assign req_level   = req_tag[TAG_LEVEL_LSB+:LEVEL_W];
  assign req_mask    = 4'b0001 << req_lane[1:0];
  assign req_addr    = req_tag[TAG_ADDR_LSB+:MEM_AW];
  assign req_wdata   = {4{rw_head_code}};
  assign ev_corr     = ev_corr_q && !load_start_q[corr_bank_q];
  assign ev_uncorr   = ev_uncorr_q && !load_start_q[uncorr_bank_q];
  assign uncorr_bank = uncorr_bank_q;

endmodule
