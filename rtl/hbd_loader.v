// Model image loader: header check, ECC encode, lane writes and CRC-32.
module hbd_loader #(
    parameter PIXEL_W  = 16,
    parameter TILE_MAX = 512,
    parameter LANES    = 16,
    parameter TREES    = 256,
    parameter DEPTH    = 6
) (
    clk,
    rst_n,
    start,
    start_bank,
    start_addr,
    start_len,
    done,
    done_code,
    hdr_model_id,
    hdr_base,
    hdr_classes,
    inj_arm,
    inj_double,
    inj_bit_a,
    inj_bit_b,
    inj_word,
    inj_done,
    rd_req_valid,
    rd_req_ready,
    rd_req_addr,
    rd_req_beats,
    rd_abort,
    rd_rsp_valid,
    rd_rsp_ready,
    rd_rsp_data,
    rd_rsp_err,
    rd_rsp_last,
    wr_valid,
    wr_ready,
    wr_idle,
    wr_level,
    wr_group,
    wr_addr,
    wr_data
);

  /* verilator lint_off UNUSEDPARAM */
  `include "hbd_params.vh"  // shared build definitions, most unused here
  /* verilator lint_on UNUSEDPARAM */

  input clk;
  input rst_n;

  // COMMAND
  input start;
  input start_bank;
  input [31:4] start_addr;
  input [31:0] start_len;
  output done;
  output [3:0] done_code;
  output [31:0] hdr_model_id;
  output [CLASSES*BASE_W-1:0] hdr_base;
  output [CLASS_W-1:0] hdr_classes;

  // ECC TEST FAULT
  input inj_arm;
  input inj_double;
  input [5:0] inj_bit_a;
  input [5:0] inj_bit_b;
  input [23:0] inj_word;
  output inj_done;

  // READ CLIENT
  output rd_req_valid;
  input rd_req_ready;
  output [31:0] rd_req_addr;
  output [RD_BEATS_W-1:0] rd_req_beats;
  output rd_abort;
  input rd_rsp_valid;
  output rd_rsp_ready;
  input [127:0] rd_rsp_data;
  input rd_rsp_err;
  /* verilator lint_off UNUSEDSIGNAL */
  input rd_rsp_last;  // beats are counted here, the checker compares it
  /* verilator lint_on UNUSEDSIGNAL */

  // LANE WRITES
  output wr_valid;
  input wr_ready;
  input wr_idle;  // every write taken so far has reached the memories
  output [LEVEL_W-1:0] wr_level;
  output [GROUP_W-1:0] wr_group;
  output [MEM_AW-1:0] wr_addr;
  output [4*CODE_W-1:0] wr_data;

  localparam integer BEAT_BITS = 128;
  localparam integer WORDS_PER_BEAT = 4;
  localparam integer FIFO_DEPTH = 4;
  localparam integer FIFO_W = BEAT_BITS + 1;  // {err, data}
  localparam integer BANK_SLOT_W = 1 + SLOT_W;

  localparam [RD_BEATS_W-1:0] BEATS = IMG_BEATS[RD_BEATS_W-1:0];
  localparam [RD_BEATS_W-1:0] LAST_BEAT = BEATS - 1'b1;
  localparam [RD_BEATS_W-1:0] HDR_BEATS = IMG_HDR_BEATS[RD_BEATS_W-1:0];
  localparam [31:0] IMG_BYTES_V = IMG_BYTES[31:0];
  localparam [31:0] TREES_V = TREES[31:0];
  localparam [31:0] DEPTH_V = DEPTH[31:0];
  localparam [31:0] CLASSES_V = CLASSES[31:0];
  localparam integer GROUP_LAST_INT = GROUPS - 1;
  localparam integer SLOT_LAST_INT = SLOTS - 1;
  localparam [GROUP_W-1:0] GROUP_LAST = GROUP_LAST_INT[GROUP_W-1:0];
  localparam [SLOT_W-1:0] SLOT_LAST = SLOT_LAST_INT[SLOT_W-1:0];

  // BEAT BUFFER
  // rd_rsp_ready follows the buffer count alone, so a stalled lane port
  // backs up into the read master instead of dropping beats.
  wire                            head_valid;
  wire [              FIFO_W-1:0] head;
  wire [           BEAT_BITS-1:0] head_data = head[BEAT_BITS-1:0];
  wire                            head_err = head[BEAT_BITS];
  wire                            pop;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [$clog2(FIFO_DEPTH+1)-1:0] fifo_count;  // in_ready alone gives the flow control
  /* verilator lint_on UNUSEDSIGNAL */

  hbd_fifo #(
      .WIDTH(FIFO_W),
      .DEPTH(FIFO_DEPTH)
  ) u_beat_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rd_rsp_valid),
      .in_ready (rd_rsp_ready),
      .in_data  ({rd_rsp_err, rd_rsp_data}),
      .out_valid(head_valid),
      .out_ready(pop),
      .out_data (head),
      .count    (fifo_count)
  );

  wire [31:0] word0 = head_data[31:0];
  wire [31:0] word1 = head_data[63:32];
  wire [31:0] word2 = head_data[95:64];
  wire [31:0] word3 = head_data[127:96];

  // ENGINE STATE
  reg run_q;
  reg req_q;
  reg fail_q;
  reg abort_q;
  reg last_q;  // image CRC beat taken
  reg [3:0] code_q;
  reg [RD_BEATS_W-1:0] beat_q;
  reg [RD_BEATS_W-1:0] body_q;
  reg bank_q;
  reg [31:4] addr_q;

  // Body position: level, node, slot, group (group fastest)
  reg [LEVEL_W-1:0] level_q;
  reg [DEPTH-1:0] node_q;
  reg [DEPTH-1:0] node_max_q;
  reg [SLOT_W-1:0] slot_q;
  reg [GROUP_W-1:0] group_q;

  // Lane write register
  reg wr_valid_q;
  reg [LEVEL_W-1:0] wr_level_q;
  reg [GROUP_W-1:0] wr_group_q;
  reg [MEM_AW-1:0] wr_addr_q;
  reg [4*CODE_W-1:0] wr_data_q;

  wire beat_is_hdr = (beat_q < HDR_BEATS);
  wire beat_is_last = (beat_q == LAST_BEAT);
  wire beat_is_body = !beat_is_hdr && !beat_is_last;
  wire slot_free = !wr_valid_q || wr_ready;
  wire take = run_q && !fail_q && !last_q && head_valid && (!beat_is_body || slot_free);
  wire good = take && !head_err;
  wire body_write = good && beat_is_body;
  wire last_take = good && beat_is_last;

  assign pop = take || (run_q && fail_q && head_valid);

  // HEADER CHECK
  // A base word must be a sign-extended 24-bit value, with bits 31:23 all equal.
  function base_bad;
    input [8:0] top;
    begin
      base_bad = (top != 9'h000) && (top != 9'h1ff);
    end
  endfunction

  wire magic_bad = (word0 != IMG_MAGIC) || (word1 != IMG_FORMAT);
  wire build_bad = (word2 != TREES_V) || (word3 != DEPTH_V);
  wire classes_bad = (word0 == 32'd0) || (word0 > CLASSES_V);
  wire bases01_bad = base_bad(word2[31:23]) || base_bad(word3[31:23]);
  wire bases23_bad = base_bad(word0[31:23]) || base_bad(word1[31:23]);
  reg [3:0] hdr_code;

  // Fields by header beat
  always @(*) begin
    case (beat_q[1:0])
      2'd0: hdr_code = magic_bad ? LERR_MAGIC : build_bad ? LERR_BUILD : LERR_NONE;
      2'd1: hdr_code = (classes_bad || bases01_bad) ? LERR_CLASSES : LERR_NONE;
      2'd2: hdr_code = bases23_bad ? LERR_CLASSES : LERR_NONE;
      default: hdr_code = LERR_NONE;
    endcase
  end

  // The first bad field is held to the last header beat, because a read
  // error on any header beat is reported ahead of the field checks.
  reg  [3:0] hdr_first_q;
  wire [3:0] hdr_first = (hdr_first_q != LERR_NONE) ? hdr_first_q : hdr_code;
  wire hdr_end = good && (beat_q == HDR_BEATS - 1'b1);
  wire hdr_fail = hdr_end && (hdr_first != LERR_NONE);
  wire beat_fail = take && head_err;
  wire fail_now = beat_fail || hdr_fail;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_first_q <= LERR_NONE;
    end else if (start) begin
      hdr_first_q <= LERR_NONE;
    end else if (good && beat_is_hdr) begin
      hdr_first_q <= hdr_first;
    end
  end

  // CRC-32 over every beat before the last
  wire [31:0] crc;

  hbd_crc32 u_crc (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_init (start),
      .in_valid(good && !beat_is_last),
      .in_data (head_data),
      .out_crc (crc)
  );

  // CRC in bits 31:0 and zero above
  wire crc_match = (crc == word0) && (word1 == 32'd0) && (word2 == 32'd0) && (word3 == 32'd0);

  // COMPLETION
  // A failed load waits one cycle after its abort, because the read master
  // can still hand over a beat in the cycle the failure is found, then
  // flushes the buffer. Every load drains its lane writes before it ends.
  wire finish = run_q && !wr_valid_q && wr_idle && ((fail_q && !abort_q && !head_valid) || last_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q   <= 1'b0;
      req_q   <= 1'b0;
      fail_q  <= 1'b0;
      abort_q <= 1'b0;
      last_q  <= 1'b0;
      code_q  <= LERR_NONE;
      beat_q  <= {RD_BEATS_W{1'b0}};
    end else begin
      abort_q <= 1'b0;
      if (start) begin
        run_q  <= 1'b1;
        req_q  <= (start_len == IMG_BYTES_V);
        fail_q <= (start_len != IMG_BYTES_V);
        last_q <= 1'b0;
        code_q <= (start_len == IMG_BYTES_V) ? LERR_NONE : LERR_LENGTH;
        beat_q <= {RD_BEATS_W{1'b0}};
      end else begin
        if (req_q && rd_req_ready) begin
          req_q <= 1'b0;
        end
        if (take) begin
          beat_q <= beat_q + 1'b1;
        end
        if (fail_now) begin
          fail_q  <= 1'b1;
          abort_q <= 1'b1;
          code_q  <= beat_fail ? LERR_RRESP : hdr_first;
        end
        if (last_take) begin
          last_q <= 1'b1;
          code_q <= crc_match ? LERR_NONE : LERR_CRC;
        end
        if (finish) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (start) begin
      bank_q <= start_bank;
      addr_q <= start_addr;
    end
  end

  // HEADER FIELDS
  reg [31:0] model_id_q;
  reg [BASE_W-1:0] base_q[0:CLASSES-1];
  reg [CLASS_W-1:0] classes_q;

  always @(posedge clk) begin
    if (good && beat_q == 1) begin
      classes_q  <= word0[CLASS_W-1:0] - 1'b1;
      model_id_q <= word1;
      base_q[0]  <= word2[BASE_W-1:0];
      base_q[1]  <= word3[BASE_W-1:0];
    end
    if (good && beat_q == 2) begin
      base_q[2] <= word0[BASE_W-1:0];
      base_q[3] <= word1[BASE_W-1:0];
    end
  end

  // BODY POSITION
  wire group_last = (group_q == GROUP_LAST);
  wire slot_last = (slot_q == SLOT_LAST);
  wire node_last = (node_q == node_max_q);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_q    <= {LEVEL_W{1'b0}};
      node_q     <= {DEPTH{1'b0}};
      node_max_q <= {DEPTH{1'b0}};
      slot_q     <= {SLOT_W{1'b0}};
      group_q    <= {GROUP_W{1'b0}};
      body_q     <= {RD_BEATS_W{1'b0}};
    end else if (start) begin
      level_q    <= {LEVEL_W{1'b0}};
      node_q     <= {DEPTH{1'b0}};
      node_max_q <= {DEPTH{1'b0}};
      slot_q     <= {SLOT_W{1'b0}};
      group_q    <= {GROUP_W{1'b0}};
      body_q     <= {RD_BEATS_W{1'b0}};
    end else if (body_write) begin
      body_q <= body_q + 1'b1;
      if (!group_last) begin
        group_q <= group_q + 1'b1;
      end else begin
        group_q <= {GROUP_W{1'b0}};
        if (!slot_last) begin
          slot_q <= slot_q + 1'b1;
        end else begin
          slot_q <= {SLOT_W{1'b0}};
          if (!node_last) begin
            node_q <= node_q + 1'b1;
          end else begin
            node_q     <= {DEPTH{1'b0}};
            node_max_q <= {node_max_q[DEPTH-2:0], 1'b1};
            level_q    <= level_q + 1'b1;
          end
        end
      end
    end
  end

  // Level memory address {bank, slot, node}, right-aligned in MEM_AW bits
  wire [MEM_AW-1:0] bank_slot = {{(MEM_AW - BANK_SLOT_W) {1'b0}}, bank_q, slot_q};
  wire [MEM_AW-1:0] body_addr = (bank_slot << level_q) | {{(MEM_AW - DEPTH) {1'b0}}, node_q};

  // ECC ENCODE AND TEST FAULT
  wire [CODE_W-1:0] inj_mask = ({{(CODE_W - 1) {1'b0}}, 1'b1} << inj_bit_a)
      | ({{(CODE_W - 1) {1'b0}}, inj_double} << inj_bit_b);
  wire inj_hit = body_write && inj_arm && ({2'b00, body_q} == inj_word[23:2]);
  wire [4*CODE_W-1:0] codes;

  genvar w;
  generate
    for (w = 0; w < WORDS_PER_BEAT; w = w + 1) begin : g_encode
      wire [CODE_W-1:0] code;
      wire lane_hit = inj_hit && (inj_word[1:0] == w);

      hbd_secded_enc u_enc (
          .in_data (head_data[DATA_W*w+:DATA_W]),
          .out_code(code)
      );

      assign codes[CODE_W*w+:CODE_W] = code ^ (lane_hit ? inj_mask : {CODE_W{1'b0}});
    end
  endgenerate

  // LANE WRITE REGISTER
  reg inj_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_valid_q <= 1'b0;
      inj_done_q <= 1'b0;
    end else begin
      inj_done_q <= inj_hit;
      if (body_write) begin
        wr_valid_q <= 1'b1;
      end else if (wr_ready) begin
        wr_valid_q <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (body_write) begin
      wr_level_q <= level_q;
      wr_group_q <= group_q;
      wr_addr_q  <= body_addr;
      wr_data_q  <= codes;
    end
  end

  // OUTPUTS
  assign done         = finish;
  assign done_code    = code_q;
  assign hdr_model_id = model_id_q;
  assign hdr_base     = {base_q[3], base_q[2], base_q[1], base_q[0]};
  assign hdr_classes  = classes_q;
  assign inj_done     = inj_done_q;

  assign rd_req_valid = req_q;
  assign rd_req_addr  = {addr_q, 4'b0000};
  assign rd_req_beats = BEATS;
  assign rd_abort     = abort_q;

  assign wr_valid     = wr_valid_q;
  assign wr_level     = wr_level_q;
  assign wr_group     = wr_group_q;
  assign wr_addr      = wr_addr_q;
  assign wr_data      = wr_data_q;

endmodule
