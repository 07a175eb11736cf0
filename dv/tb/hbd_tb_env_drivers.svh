typedef class hbd_pixel_driver;
typedef class hbd_record_scoreboard;

// APB MASTER
class hbd_apb_op extends hbd_wait_condition;
  bit write;
  int unsigned addr;
  int unsigned data;
  int unsigned strb = 4'hF;
  int unsigned pprot;
  bit compare = 1'b1;
  bit sync;
  int sync_tag = -1;
  int sync_line;
  int sync_beat;
  int sync_offset;
  bit armed;  // sync beat released
  longint unsigned start_edge;  // edge at which the access may begin
  bit started;
  bit done;
  bit aborted;
  int unsigned rdata;
  bit slverr;
  longint unsigned edge_n;

  virtual function bit met();
    return done;
  endfunction
endclass

typedef enum int {
  APB_IDLE,
  APB_SETUP,
  APB_ACCESS
} apb_state_t;

class hbd_apb_master;
  virtual hbd_apb_if vif;
  hbd_pixel_driver stream;
  hbd_record_scoreboard records;

  hbd_apb_op queue[$];
  hbd_apb_op cur;
  apb_state_t state = APB_IDLE;
  longint unsigned last_edge;
  bit pprot_random;
  int unsigned pprot_idle;
  int unsigned pprot_values;  // bit v: an access was driven with pprot v
  longint unsigned axis_release;  // a held sync beat may be driven after this edge
  hbd_apb_op sync_running;  // sync write started and not yet verified
  longint unsigned sync_beat_edge;  // edge that transferred its beat
  longint unsigned apb_from;  // the driver stays idle up to this edge

  function new(virtual hbd_apb_if vif);
    this.vif = vif;
  endfunction

  task issue(hbd_apb_op op);
    hbd_sleeper s = new;
    queue.push_back(op);
    s.from = edge_n + 1;
    s.condition = op;
    sleep(s);
  endtask

  // COMPLETION
  function void complete(longint unsigned n, int unsigned prdata, bit pslverr);
    hbd_apb_op op = cur;
    op.done = 1'b1;
    op.edge_n = n;
    op.rdata = prdata;
    op.slverr = pslverr;
    last_edge = n;
    cur = null;
    state = APB_IDLE;
    if (op.write) begin
      int exp_err = hbd_ref_apb_write(ref_model, n, op.addr, op.data, op.strb);
      int unsigned a = op.addr & 32'hFFC;
      `CHECK(pslverr == (exp_err != 0), ("APB write 0x%03x = 0x%08x: PSLVERR %0d, expected %0d",
                                         op.addr, op.data, pslverr, exp_err))
      if (!pslverr && a == REG_RING_BASE) records.ring_config(op.data & 32'hFFFF_FF00, 1'b1);
      if (!pslverr && a == REG_RING_SIZE) records.ring_config(op.data & 32'hFFFF, 1'b0);
    end else if (op.compare) begin
      int unsigned exp_value, mask, lo, hi;
      int exp_err, ranged;
      bit ok;
      hbd_ref_advance(ref_model, n);
      exp_err = hbd_ref_read_expect(ref_model, exp_value, mask, lo, hi, ranged);
      ok = ((prdata & mask) == (exp_value & mask)) && (pslverr == (exp_err != 0));
      `CHECK(ok, ("APB read 0x%03x = 0x%08x err %0d, expected 0x%08x err %0d under mask 0x%08x",
                  op.addr, prdata, pslverr, exp_value, exp_err, mask))
      if (!pslverr && ranged != 0)
        `CHECK(prdata >= lo && prdata <= hi, ("APB read 0x%03x = %0d, expected %0d to %0d",
                                              op.addr, prdata, lo, hi))
    end
  endfunction

  function void abort();
    if (cur != null) begin
      cur.done = 1'b1;
      cur.aborted = 1'b1;
      cur = null;
    end
    foreach (queue[i]) begin
      queue[i].done = 1'b1;
      queue[i].aborted = 1'b1;
    end
    queue.delete();
    state = APB_IDLE;
  endfunction

  // A write meant to meet a beat must land exactly its offset of edges after it.
  function void sync_verify();
    if (sync_running == null || !sync_running.done || sync_beat_edge == 0) return;
    if (!sync_running.aborted)
      `CHECK(longint'(sync_running.edge_n) - longint'(sync_beat_edge) == longint'(sync_running.sync_offset),
             ("write to 0x%03x meant for %0d edges after beat %0d of line %0d landed at edge %0d, beat at %0d",
              sync_running.addr, sync_running.sync_offset, sync_running.sync_beat,
              sync_running.sync_line, sync_running.edge_n, sync_beat_edge))
    sync_running = null;
  endfunction

  // DRIVE FOR THE NEXT CYCLE
  function void drive_idle();
    vif.psel = 1'b0;
    vif.penable = 1'b0;
    vif.pwrite = 1'b0;
    vif.paddr = '0;
    vif.pwdata = '0;
    vif.pstrb = '0;
  endfunction

  function void drive(longint unsigned n);
    if (state == APB_IDLE && queue.size() != 0 && n >= apb_from) begin
      hbd_apb_op op = queue[0];
      bit go = 1'b1;
      // Past one edge after the beat, the beat goes at once and the access
      // start waits for it.
      if (op.sync && !op.armed && stream.at(op.sync_tag, op.sync_line, op.sync_beat)) begin
        int lead = op.sync_offset > 1 ? op.sync_offset - 1 : 0;
        axis_release = n + 1 - u64_t'(longint'(op.sync_offset - lead));
        op.armed = 1'b1;
        op.start_edge = n + u64_t'(lead);
        `CHECK(sync_running == null || !sync_running.done || sync_running.aborted,
               ("write to 0x%03x landed but its beat was never transferred",
                sync_running != null ? sync_running.addr : 0))
        sync_running = op;
        sync_beat_edge = 0;
      end
      if (op.sync) go = op.armed && n >= op.start_edge;
      if (go) begin
        void'(queue.pop_front());
        op.started = 1'b1;
        if (pprot_random) op.pprot = rand_range(0, 7);
        pprot_values |= 32'd1 << op.pprot;
        cur = op;
        state = APB_SETUP;
        // The read returns the register as it stands in this setup cycle.
        if (!op.write) hbd_ref_read_setup(ref_model, n, op.addr);
      end
    end else if (state == APB_SETUP) begin
      state = APB_ACCESS;
    end
    vif.psel = state != APB_IDLE;
    vif.penable = state == APB_ACCESS;
    if (cur != null) begin
      vif.pwrite = cur.write;
      vif.paddr = cur.addr[11:0];
      vif.pwdata = cur.data;
      vif.pstrb = cur.write ? cur.strb[3:0] : 4'd0;
    end else begin
      vif.pwrite = 1'b0;
      vif.paddr = '0;
      vif.pwdata = '0;
      vif.pstrb = '0;
    end
  endfunction

  // Driven on every edge, reset included, as a random value between accesses
  // when asked for.
  function void drive_pprot();
    if (cur != null) begin
      vif.pprot = cur.pprot[2:0];
      return;
    end
    if (pprot_random) pprot_idle = rand_range(0, 7);
    vif.pprot = pprot_idle[2:0];
  endfunction
endclass

// PIXEL STREAM DRIVER
typedef enum int {
  ITEM_FRAME,
  ITEM_BEATS,
  ITEM_IDLE
} item_kind_t;

class hbd_axis_item;
  int tag;
  item_kind_t kind = ITEM_FRAME;
  hbd_frame frame;
  beat_t beats[$];
  stream_opts_t opt = stream_opts();
  int line;
  int beat;
  int index;
  int gap;
  bit ended;
  int unsigned frame_num;
  longint unsigned last_edge;

  function int lines();
    return opt.lines >= 0 ? opt.lines : frame.h;
  endfunction

  function int line_beats(int y);
    if (y == opt.short_line) return opt.short_beat + 1;
    if (y == opt.long_line) return frame.w / 4 + opt.long_extra;
    return frame.w / 4;
  endfunction

  function bit peek(output beat_t b);
    b = '{data: 0, user: 0, last: 0};
    if (kind == ITEM_BEATS) begin
      if (index >= beats.size()) return 1'b0;
      b = beats[index];
      return 1'b1;
    end
    if (kind != ITEM_FRAME || line >= lines()) return 1'b0;
    if (beat < frame.w / 4) begin
      int base = line * frame.w + 4 * beat;
      b.data = {frame.pix[base+3], frame.pix[base+2], frame.pix[base+1], frame.pix[base]};
    end
    b.user = line == 0 && beat == 0;
    b.last = beat == line_beats(line) - 1;
    return 1'b1;
  endfunction

  function void advance();
    if (kind == ITEM_BEATS) begin
      index++;
      return;
    end
    if (++beat == line_beats(line)) begin
      beat = 0;
      if (++line < lines()) gap += opt.line_gap;
    end
  endfunction

  function bit is_at(int at_line, int at_beat);
    return kind == ITEM_BEATS ? index == at_beat : line == at_line && beat == at_beat;
  endfunction
endclass

class hbd_pixel_driver;
  virtual hbd_axis_if vif;
  hbd_apb_master apb;

  hbd_axis_item queue[$];
  hbd_axis_item items[int];
  int next_tag = 1;
  bit axis_valid;
  beat_t axis_beat;
  hbd_axis_item owner;
  longint unsigned beats_total;
  longint unsigned tready_low;
  longint unsigned stream_from;  // the driver stays idle up to this edge

  // Port values for the next cycle, written to the ports by tb_top
  bit tvalid;
  bit [63:0] tdata;
  bit tuser;
  bit tlast;

  // frame tag to measured frame, kept by the measurement
  function new(virtual hbd_axis_if vif);
    this.vif = vif;
    axis_beat = '{data: 0, user: 0, last: 0};
  endfunction

  function int push(hbd_axis_item it);
    it.tag = next_tag++;
    items[it.tag] = it;
    queue.push_back(it);
    return it.tag;
  endfunction

  function bit idle();
    return queue.size() == 0 && !axis_valid;
  endfunction

  function bit at(int tag, int line, int beat);
    hbd_axis_item it;
    if (axis_valid || queue.size() == 0) return 1'b0;
    it = queue[0];
    if (it.tag != tag || it.ended) return 1'b0;
    return it.is_at(line, beat);
  endfunction

  function bit sync_hold(hbd_axis_item it, longint unsigned n);
    hbd_apb_op op;
    if (apb.cur != null && apb.cur.sync) op = apb.cur;
    if (op == null && apb.queue.size() != 0 && apb.queue[0].sync) op = apb.queue[0];
    // A write meant to land two or more edges before its beat completes
    // first, and still holds the beat.
    if (op == null && apb.sync_running != null && apb.sync_running.armed && apb.sync_beat_edge == 0)
      op = apb.sync_running;
    if (op == null || op.sync_tag != it.tag) return 1'b0;
    if (!it.is_at(op.sync_line, op.sync_beat)) return 1'b0;
    return !op.armed || n < apb.axis_release;
  endfunction

  function void abort();
    queue.delete();
    axis_valid = 1'b0;
    owner = null;
  endfunction

  // DRIVE FOR THE NEXT CYCLE
  function void drive_idle();
    tvalid = 1'b0;
    tdata = '0;
    tuser = 1'b0;
    tlast = 1'b0;
  endfunction

  function void drive(longint unsigned n);
    while (!axis_valid && n >= stream_from && queue.size() != 0) begin
      hbd_axis_item it = queue[0];
      beat_t b;
      bit released;
      if (it.gap > 0) begin
        it.gap--;
        break;
      end
      if (it.ended || !it.peek(b)) begin
        if (!it.ended) begin
          it.ended = 1'b1;
          it.gap = it.opt.after;
          continue;
        end
        void'(queue.pop_front());
        continue;
      end
      if (sync_hold(it, n)) break;
      released = apb.sync_running != null && !apb.sync_running.done && apb.sync_running.sync_tag == it.tag;
      if (!released && it.opt.p_idle > 0.0 && rand_unit() < it.opt.p_idle) break;
      axis_valid = 1'b1;
      axis_beat = b;
      owner = it;
    end
    tvalid = axis_valid;
    tdata = axis_beat.data;
    tuser = axis_valid && axis_beat.user;
    tlast = axis_valid && axis_beat.last;
  endfunction
endclass
