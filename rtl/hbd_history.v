// Tile history: nine frame slots per tile, the previous entry and the 8-frame minimum.
module hbd_history #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6,
    parameter PREV_AT  = 3,   // offset at which prev_* is first valid, checked below
    parameter MIN_AT   = 10   // offset at which min_* is first valid, checked below
) (
    clk,
    rst_n,
    tok_valid,
    tok_kind,
    tok_tile,
    tok_hist_reset,
    tok_accepted,
    wr_valid,
    wr_n,
    wr_m10,
    wr_m01,
    wr_peak,
    wr_log,
    hist_none,
    prev_n,
    prev_m10,
    prev_m01,
    prev_peak,
    prev_log,
    prev_empty,
    min_valid,
    min_log
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"  // shared build definitions, most unused here
  /* verilator lint_on UNUSEDPARAM */

  localparam integer HSLOT_W = 4;  // history slot 0..8
  localparam integer COUNT_W = 4;  // kept frames 0..8
  localparam integer HIST_AW = HSLOT_W + TILE_IDX_W;
  localparam integer HIST_WORDS = HIST_SLOTS * TILES_MAX;
  localparam integer SLOT_LAST_INT = HIST_SLOTS - 1;
  localparam [HSLOT_W-1:0] SLOT_LAST = SLOT_LAST_INT[HSLOT_W-1:0];
  localparam [COUNT_W-1:0] COUNT_FULL = HIST_FRAMES[COUNT_W-1:0];

  // Entry: {empty, log2 N, peak, M01, M10, N}
  localparam integer ENT_N_LSB = 0;
  localparam integer ENT_M10_LSB = ENT_N_LSB + M00_W;
  localparam integer ENT_M01_LSB = ENT_M10_LSB + M10_W;
  localparam integer ENT_PEAK_LSB = ENT_M01_LSB + M10_W;
  localparam integer ENT_LOG_LSB = ENT_PEAK_LSB + PIXEL_W;
  localparam integer ENT_EMPTY = ENT_LOG_LSB + LOG_W;
  localparam integer ENTRY_W = ENT_EMPTY + 1;

  // Reads go out one cycle after the tile token, the RAM answers a cycle
  // later and the answer is registered, so the read offsets are fixed.
  localparam integer RD_AT = 1;
  localparam integer PREV_STRUCT = RD_AT + 2;
  localparam integer MIN_STRUCT = RD_AT + HIST_FRAMES + 1;

  input clk;
  input rst_n;

  // TOKEN STREAM AT THE ENGINE INPUT
  input tok_valid;
  input [1:0] tok_kind;
  input [TILE_IDX_W-1:0] tok_tile;
  input tok_hist_reset;  // CTX_HIST_RESET of a SOF token
  input tok_accepted;  // EOF_ACCEPTED of an EOF token

  // ENTRY OF THE CURRENT TILE
  input wr_valid;
  input [M00_W-1:0] wr_n;
  input [M10_W-1:0] wr_m10;
  input [M10_W-1:0] wr_m01;
  input [PIXEL_W-1:0] wr_peak;
  input [LOG_W-1:0] wr_log;

  // HISTORY OF THE CURRENT TILE
  output hist_none;  // flagged frame or no kept frame
  output [M00_W-1:0] prev_n;
  output [M10_W-1:0] prev_m10;
  output [M10_W-1:0] prev_m01;
  output [PIXEL_W-1:0] prev_peak;
  output [LOG_W-1:0] prev_log;
  output prev_empty;
  output min_valid;
  output [LOG_W-1:0] min_log;

  generate
    if (PREV_AT != PREV_STRUCT || MIN_AT != MIN_STRUCT) begin : g_timing_check
      hbd_history_offsets_differ_from_structure u_timing_check ();
    end
  endgenerate

  wire tile_in = tok_valid && (tok_kind == TOK_TILE);
  wire sof_in = tok_valid && (tok_kind == TOK_SOF);
  wire eof_in = tok_valid && (tok_kind == TOK_EOF);

  // RING STATE
  // Kept frames sit in slots newest, newest - 1, ... (mod 9). A frame writes
  // the slot after newest, which no kept frame uses, and the ring advances
  // only at the accepted end of that frame.
  reg [HSLOT_W-1:0] hist_newest_q;
  reg [COUNT_W-1:0] hist_count_q;
  reg hist_frame_reset_q;

  wire hist_wrap = (hist_newest_q == SLOT_LAST);
  wire [HSLOT_W-1:0] hist_spare = hist_wrap ? {HSLOT_W{1'b0}} : hist_newest_q + 1'b1;
  wire hist_commit = eof_in && tok_accepted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hist_newest_q      <= SLOT_LAST;
      hist_count_q       <= {COUNT_W{1'b0}};
      hist_frame_reset_q <= 1'b0;
    end else begin
      if (sof_in) begin
        hist_frame_reset_q <= tok_hist_reset;
      end

      if (hist_commit) begin
        hist_newest_q <= hist_spare;
        if (hist_frame_reset_q) begin
          hist_count_q <= {{(COUNT_W - 1) {1'b0}}, 1'b1};
        end else if (hist_count_q != COUNT_FULL) begin
          hist_count_q <= hist_count_q + 1'b1;
        end
      end
    end
  end

  // TILE VIEW
  // A tile takes its own copy of the ring state, because the end of its
  // frame can reach the ring while its reads are still going out.
  reg [TILE_IDX_W-1:0] view_tile_q;
  reg [HSLOT_W-1:0] view_rd_slot_q;
  reg [HSLOT_W-1:0] view_wr_slot_q;
  reg [HIST_FRAMES-1:0] view_mask_q;  // bit j: entry j is kept and may be read
  reg view_none_q;

  reg [HIST_FRAMES-1:0] view_mask;
  integer j;

  always @(*) begin
    for (j = 0; j < HIST_FRAMES; j = j + 1) begin
      view_mask[j] = (j < hist_count_q) && !hist_frame_reset_q;
    end
  end

  // READ SEQUENCE
  reg [HIST_FRAMES-1:0] rd_step_q;  // bit j: read of entry j this cycle
  reg rsp_first_q;  // answer to the read of entry 0
  reg rsp_ok_q;

  wire rd_en = |(rd_step_q & view_mask_q);
  wire [HSLOT_W-1:0] rd_slot_next = (view_rd_slot_q == {HSLOT_W{1'b0}}) ? SLOT_LAST
                                                                       : view_rd_slot_q - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      view_tile_q    <= {TILE_IDX_W{1'b0}};
      view_rd_slot_q <= {HSLOT_W{1'b0}};
      view_wr_slot_q <= {HSLOT_W{1'b0}};
      view_mask_q    <= {HIST_FRAMES{1'b0}};
      view_none_q    <= 1'b1;
      rd_step_q      <= {HIST_FRAMES{1'b0}};
      rsp_first_q    <= 1'b0;
      rsp_ok_q       <= 1'b0;
    end else begin
      if (tile_in) begin
        view_tile_q    <= tok_tile;
        view_rd_slot_q <= hist_newest_q;
        view_wr_slot_q <= hist_spare;
        view_mask_q    <= view_mask;
        view_none_q    <= hist_frame_reset_q || (hist_count_q == {COUNT_W{1'b0}});
      end else if (|rd_step_q) begin
        view_rd_slot_q <= rd_slot_next;
      end

      rd_step_q <= {rd_step_q[HIST_FRAMES-2:0], tile_in};
      rsp_first_q <= rd_step_q[0];
      rsp_ok_q <= rd_en;
    end
  end

  // MEMORY
  // Eight reads and one write per tile fit the 16-cycle interval of one
  // single-port RAM. The write comes after the tile's last read, and the
  // next tile's first read is at least 16 cycles after its own.
  wire [ENTRY_W-1:0] wr_entry = {~|wr_n, wr_log, wr_peak, wr_m01, wr_m10, wr_n};
  wire [HSLOT_W-1:0] ram_slot = wr_valid ? view_wr_slot_q : view_rd_slot_q;
  wire [HIST_AW-1:0] ram_addr = {ram_slot, view_tile_q};
  wire [ENTRY_W-1:0] ram_rdata;

  hbd_ram_sp #(
      .WORDS(HIST_WORDS),
      .WIDTH(ENTRY_W),
      .AW   (HIST_AW)
  ) u_ram (
      .clk  (clk),
      .en   (rd_en || wr_valid),
      .we   (wr_valid),
      .addr (ram_addr),
      .wdata(wr_entry),
      .rdata(ram_rdata)
  );

  wire [M00_W-1:0] ent_n = ram_rdata[ENT_N_LSB+:M00_W];
  wire [LOG_W-1:0] ent_log = ram_rdata[ENT_LOG_LSB+:LOG_W];
  wire ent_empty = ram_rdata[ENT_EMPTY];

  // PREVIOUS ENTRY
  reg [M00_W-1:0] prev_n_q;
  reg [M10_W-1:0] prev_m10_q;
  reg [M10_W-1:0] prev_m01_q;
  reg [PIXEL_W-1:0] prev_peak_q;
  reg [LOG_W-1:0] prev_log_q;
  reg prev_empty_q;

  always @(posedge clk) begin
    if (rsp_first_q) begin
      prev_n_q     <= ent_n;
      prev_m10_q   <= ram_rdata[ENT_M10_LSB+:M10_W];
      prev_m01_q   <= ram_rdata[ENT_M01_LSB+:M10_W];
      prev_peak_q  <= ram_rdata[ENT_PEAK_LSB+:PIXEL_W];
      prev_log_q   <= ent_log;
      prev_empty_q <= ent_empty;
    end
  end

  // RUNNING MINIMUM
  // Equal N give equal log2 values, so ties need no rule.
  reg min_valid_q;
  reg [M00_W-1:0] min_n_q;
  reg [LOG_W-1:0] min_log_q;

  wire min_take = rsp_ok_q && !ent_empty && (rsp_first_q || !min_valid_q || (ent_n < min_n_q));

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_valid_q <= 1'b0;
    end else if (rsp_first_q) begin
      min_valid_q <= min_take;
    end else if (min_take) begin
      min_valid_q <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (min_take) begin
      min_n_q   <= ent_n;
      min_log_q <= ent_log;
    end
  end

  // OUTPUTS
  assign hist_none  = view_none_q;
  assign prev_n     = prev_n_q;
  assign prev_m10   = prev_m10_q;
  assign prev_m01   = prev_m01_q;
  assign prev_peak  = prev_peak_q;
  assign prev_log   = prev_log_q;
  assign prev_empty = prev_empty_q;
  assign min_valid  = min_valid_q;
  assign min_log    = min_log_q;

endmodule
