// ENVIRONMENT
typedef class hbd_env;

class hbd_start_ready extends hbd_wait_condition;
  hbd_env env;

  function new(hbd_env env);
    this.env = env;
  endfunction

  virtual function bit met();
    return edge_n >= env.hold_until && env.rst_left == 0;
  endfunction
endclass

class hbd_env;
  virtual hbd_pins_if pins;
  hbd_apb_master apb;
  hbd_pixel_driver stream;
  hbd_memory memory;
  hbd_axi_read_slave read_slave;
  hbd_axi_write_slave write_slave;
  hbd_record_scoreboard records;
  hbd_trigger_monitor triggers;
  hbd_measure measure;
  hbd_case_loader cases;

  virtual hbd_axi_rd_if rd_vif;

  // RESET STATE
  int rst_left = RESET_CYCLES;  // cycles rst_n is still driven low
  longint unsigned hold_until;  // drivers stay idle up to this edge
  bit stream_early;  // the next release drives beats from its first edge
  bit apb_early;  // the next release lets an access complete at edge r + 3
  beats_t release_beats;  // queued for the next release as the reset begins
  int release_tag;  // stream item of the last release beats
  longint unsigned released_at;  // edge r of the last release
  bit in_reset = 1'b1;
  int fall_ps;  // rst_n falls this many ps ahead of the edge, 0 for 1 ps after the edge before
  int rise_ps;  // the same for the rise
  bit pulse_due;  // a pulse of rst_n goes in the next cycle, between two edges
  int pulse_fall_ps;  // ps ahead of the edge after the pulse
  int pulse_rise_ps;
  longint unsigned pulses;
  longint unsigned rst_drive_time;
  longint unsigned period_ps;
  bit rd_port_missing;

  function new(virtual hbd_apb_if apb_vif, virtual hbd_axis_if axis_vif,
               virtual hbd_axi_rd_if rd_vif, virtual hbd_axi_wr_if wr_vif,
               virtual hbd_pins_if pins_vif);
    pins = pins_vif;
    this.rd_vif = rd_vif;
    memory = new;
    read_slave = new(rd_vif, memory);
    write_slave = new(wr_vif, memory);
    apb = new(apb_vif);
    stream = new(axis_vif);
    records = new(wr_vif, memory);
    triggers = new(pins_vif);
    measure = new;
    cases = new;
    apb.stream = stream;
    apb.records = records;
    stream.apb = apb;
  endfunction

  // PIXEL BEAT SAMPLE
  function void axis_sample(longint unsigned n, bit tready);
    hbd_axis_item it;
    hbd_apb_op sync = apb.sync_running;
    if (!in_reset && !tready) stream.tready_low++;
    if (!stream.axis_valid || !tready) return;
    hbd_ref_beat(ref_model, n, stream.axis_beat.data, int'(stream.axis_beat.user),
                 int'(stream.axis_beat.last));
    stream.beats_total++;
    it = stream.owner;
    if (sync != null && sync.sync_tag == it.tag && apb.sync_beat_edge == 0 &&
        it.is_at(sync.sync_line, sync.sync_beat))
      apb.sync_beat_edge = n;
    if (stream.axis_beat.user) begin
      int unsigned v, m;
      void'(hbd_ref_reg_expect(ref_model, REG_FRAME_NUM, v, m));
      if (it.frame_num == 0 && verbose) info($sformatf("frame %0d starts", v));
      it.frame_num = v;
      measure.frame_started(it.tag, v);
    end
    it.last_edge = n;
    it.advance();
    if (verbose && it.kind == ITEM_FRAME && it.line == it.lines() && it.beat == 0)
      info($sformatf("frame %0d last beat", it.frame_num));
    stream.axis_valid = 1'b0;
    stream.owner = null;
  endfunction

  // OUTPUTS IN RESET
  // Every edge that samples rst_n low, and edges r to r + 2, see the reset
  // values, because the block is held in reset through edge r + 1. The AXI
  // valids are low as AXI4 requires of a master in reset. Nothing is said of
  // rready or pready there, so they are not checked.
  // Edge 1 is skipped, because it showed random output values in every test.
  // When the synchronizer's output starts low, the fall of rst_n before edge 1
  // likely gives the flops no falling edge, so they reset only at edge 1.
  function void reset_outputs(longint unsigned n);
    bit arvalid;
    if (n < 2) return;
    if (!in_reset && !(released_at != 0 && n <= released_at + 2)) return;
    if (rd_vif == null) begin
      if (!rd_port_missing) check_fail("the env has no handle on the AXI read port");
      rd_port_missing = 1'b1;
      arvalid = 1'b1;
    end else begin
      arvalid = rd_vif.cb.arvalid;
    end
    `CHECK(pins.cb.trigger_o === 1'b0 && pins.cb.irq_o === 1'b0,
           ("trigger_o %b and irq_o %b at edge %0d in reset, 0 expected", pins.cb.trigger_o,
            pins.cb.irq_o, n))
    `CHECK(stream.vif.cb.tready === 1'b1, ("s_axis_tready %b at edge %0d in reset, 1 expected",
                                           stream.vif.cb.tready, n))
    `CHECK(arvalid === 1'b0 && records.vif.cb.awvalid === 1'b0 && records.vif.cb.wvalid === 1'b0,
           ("m_axi_arvalid %b, m_axi_awvalid %b and m_axi_wvalid %b at edge %0d in reset, 0 expected",
            arvalid, records.vif.cb.awvalid, records.vif.cb.wvalid, n))
  endfunction

  // SAMPLES OF THIS EDGE, in the order the model wants them
  function void sample(longint unsigned n);
    reset_outputs(n);
    triggers.sample_irq();
    if (in_reset) return;
    if (apb.state == APB_ACCESS && apb.vif.cb.pready)
      apb.complete(n, apb.vif.cb.prdata, apb.vif.cb.pslverr);
    axis_sample(n, stream.vif.cb.tready);
    apb.sync_verify();
    records.sample_response(n);
    records.records_due(n);
    triggers.sample(n);
  endfunction

  // RESET
  // The release beats are queued here, after the abort, so they survive it.
  function void enter_reset();
    hbd_ref_reset(ref_model);
    apb.abort();
    stream.abort();
    apb.sync_running = null;
    triggers.reset();
    records.reset();
    memory.wr_reset();
    memory.write_bursts = 0;
    in_reset = 1'b1;
    if (release_beats.size() != 0) begin
      hbd_axis_item it = new;
      it.kind = ITEM_BEATS;
      it.beats = release_beats;
      release_tag = stream.push(it);
      release_beats.delete();
    end
  endfunction

  // Drivers for a release at edge r
  function void plan_release(longint unsigned r);
    hold_until = r - 1 + RESET_IGNORE;
    stream.stream_from = stream_early ? r - 1 : hold_until;
    apb.apb_from = apb_early ? r + 1 : hold_until;
    stream_early = 1'b0;
    apb_early = 1'b0;
  endfunction

  function void reset_logic(longint unsigned n);
    if (rst_left > 0) begin
      if (!in_reset) enter_reset();
      rst_left--;
      drive_rst(1'b0);
      if (rst_left == 0) plan_release(n + 2);
    end else begin
      drive_rst(1'b1);
      if (in_reset) begin
        released_at = n + 1;
        hbd_ref_release(ref_model, released_at);
      end else if (pulse_due) begin
        start_pulse(n);
      end
      in_reset = 1'b0;
    end
  endfunction

  // rst_n falls and rises again in the cycle after edge n, so no edge
  // samples it low and edge n + 1 is edge r.
  function void start_pulse(longint unsigned n);
    int fall_delay = int'(period_ps) - 1 - pulse_fall_ps;
    int width = pulse_fall_ps - pulse_rise_ps;
    pulse_due = 1'b0;
    enter_reset();
    plan_release(n + 1);
    released_at = n + 1;
    hbd_ref_release(ref_model, released_at);
    pulses++;
    fork
      begin
        #(fall_delay) pins.rst_n = 1'b0;
        slaves_reset();
        ->ports_event;
        #(width) pins.rst_n = 1'b1;
      end
    join_none
  endfunction

  // Called 1 ps after every edge. With an offset the change moves from now to
  // that many ps ahead of the next edge, so it still acts at that edge.
  function void drive_rst(bit level);
    longint unsigned t = $time;
    int offset = level ? rise_ps : fall_ps;
    if (rst_drive_time != 0) period_ps = t - rst_drive_time;
    rst_drive_time = t;
    if (pins.rst_n === level) return;
    if (offset <= 0 || longint'(period_ps) <= longint'(offset) + 1) begin
      pins.rst_n = level;
      return;
    end
    fork
      begin
        #(period_ps - 1 - longint'(offset)) pins.rst_n = level;
        if (!level) begin
          slaves_reset();
          ->ports_event;
        end
      end
    join_none
  endfunction

  // The slaves reset at once when rst_n falls between edges. A fall that
  // comes with the drivers lets the write slave finish the edge's work first.
  function void slaves_reset();
    write_slave.work();
    write_slave.reset();
    read_slave.reset();
  endfunction

  // DRIVE FOR THE NEXT CYCLE
  // The APB goes first, because a write meant to meet a beat releases it.
  function void drive(longint unsigned n);
    if (in_reset || n < apb.apb_from) apb.drive_idle();
    else apb.drive(n);
    if (in_reset || n < stream.stream_from) stream.drive_idle();
    else stream.drive(n);
    apb.drive_pprot();
  endfunction

  task wait_ready();
    hbd_start_ready ready = new(this);
    hbd_sleeper s = new;
    s.from = edge_n + 1;
    s.condition = ready;
    sleep(s);
  endtask

  function void final_report();
    int warnings = hbd_ref_warnings(ref_model);
    `CHECK(warnings == 0, ("the model found %0d stimulus inconsistencies", warnings))
    measure.close();
    $display("%s: %0d passed, %0d failed", test_name, passes, fails);
    $fflush();
  endfunction

  // EDGE STEPS
  // The edge process of tb_top calls edge_sample at the edge, then releases
  // the waiting threads, then calls edge_drive 1 ps later and writes the
  // ports of the stream driver and the slaves.
  function void edge_sample();
    bit reset_low = pins.rst_n !== 1'b1;
    longint unsigned t = $time;
    if (edge_n != 0) edge_period = t - edge_time;
    edge_time = t;
    edge_n++;
    sample(edge_n);
    read_slave.step(reset_low);
    write_slave.sample(reset_low);
  endfunction

  function void edge_drive();
    reset_logic(edge_n);
    drive(edge_n);
    if (pins.rst_n !== 1'b1) slaves_reset();
    else write_slave.work();
    if (!finished && edge_n >= budget_edge) begin
      check_fail($sformatf("watchdog: test %s did not finish within its budget of %0d cycles",
                           test_name, edge_n));
      finished = 1'b1;
    end
    if (finished) begin
      final_report();
      $finish;
    end
  endfunction
endclass

hbd_env env;

// START
function automatic void env_start(virtual hbd_apb_if apb_vif, virtual hbd_axis_if axis_vif,
                                  virtual hbd_axi_rd_if rd_vif, virtual hbd_axi_wr_if wr_vif,
                                  virtual hbd_pins_if pins_vif,
                                  string test, string cases, string out, int seed,
                                  int pixel_w, int tile_max, int lanes, int trees, int depth,
                                  longint unsigned budget);
  hbd_measure_hook measure_hook;
  hbd_dump_hook dump_hook;
  sv_mode = 1'b1;
  test_name = test;
  cases_dir = cases;
  verbose = plusarg("verbose") != "";
  out_path = out;
  rng_state = u64_t'(seed);
  build.pixel_w = pixel_w;
  build.tile_max = tile_max;
  build.lanes = lanes;
  build.trees = trees;
  build.depth = depth;
  ref_model = hbd_ref_new(pixel_w, tile_max, lanes, trees, depth);
  build.latency = hbd_ref_latency(ref_model);
  budget_edge = budget;
  env = new(apb_vif, axis_vif, rd_vif, wr_vif, pins_vif);
  measure_hook = new(env.measure);
  dump_hook = new(env.measure);
  env.records.hooks.push_back(measure_hook);
  env.records.hooks.push_back(dump_hook);
  info($sformatf("test %s, seed %0d, build PIXEL_W %0d TILE_MAX %0d LANES %0d TREES %0d DEPTH %0d, L %0d",
                 test, seed, pixel_w, tile_max, lanes, trees, depth, build.latency));
endfunction

// The test starts once the first reset is over and the drivers are free.
// The wait runs in a class task because a wait on a class event in module
// code becomes a static trigger that is tested at every evaluation pass for
// the rest of the run.
task automatic wait_start();
  env.wait_ready();
endtask

function automatic void test_done();
  finished = 1'b1;
endfunction

// APB
task automatic rd_value(int unsigned a, output int unsigned data);
  hbd_apb_op op = new;
  op.addr = a;
  env.apb.issue(op);
  data = op.rdata;
endtask

task automatic rd(int unsigned a);
  int unsigned data;
  rd_value(a, data);
endtask

task automatic rd_raw(int unsigned a, output int unsigned data);
  hbd_apb_op op = new;
  op.addr = a;
  op.compare = 1'b0;
  env.apb.issue(op);
  data = op.rdata;
endtask

task automatic wr_ok(int unsigned a, int unsigned d, int unsigned strb, output bit ok);
  hbd_apb_op op = new;
  op.write = 1'b1;
  op.addr = a;
  op.data = d;
  op.strb = strb;
  env.apb.issue(op);
  ok = !op.slverr;
endtask

task automatic wr(int unsigned a, int unsigned d, int unsigned strb = 4'hF);
  bit ok;
  wr_ok(a, d, strb, ok);
endtask

// A write whose access completes offset edges after the edge that transfers
// beat (line, beat) of stream item tag (negative offset: before it).
task automatic wr_at_ok(int unsigned a, int unsigned d, int tag, int line, int beat, int offset,
                        output bit ok);
  hbd_apb_op op = new;
  op.write = 1'b1;
  op.addr = a;
  op.data = d;
  op.sync = 1'b1;
  op.sync_tag = tag;
  op.sync_line = line;
  op.sync_beat = beat;
  op.sync_offset = offset;
  env.apb.issue(op);
  ok = !op.slverr;
endtask

task automatic wr_at(int unsigned a, int unsigned d, int tag, int line, int beat,
                     int offset = 0);
  bit ok;
  wr_at_ok(a, d, tag, line, beat, offset, ok);
endtask

// Queued, not waited for
function automatic void wr_async(int unsigned a, int unsigned d);
  hbd_apb_op op = new;
  op.write = 1'b1;
  op.addr = a;
  op.data = d;
  env.apb.queue.push_back(op);
endfunction

task automatic ctrl(int b);
  wr(REG_CTRL, 32'd1 << b);
endtask

function automatic longint unsigned last_access_edge();
  return env.apb.last_edge;
endfunction

// A random pprot on every access, else 0
function automatic void apb_pprot_random(bit on);
  env.apb.pprot_random = on;
  env.apb.pprot_idle = 0;
endfunction

// Bit v set once an access was driven with pprot v
function automatic int unsigned apb_pprot_values();
  return env.apb.pprot_values;
endfunction

// PIXEL STREAM
function automatic int send_frame(hbd_frame f, stream_opts_t o);
  hbd_axis_item it = new;
  it.kind = ITEM_FRAME;
  it.frame = f;
  it.opt = o;
  return env.stream.push(it);
endfunction

function automatic int send_beats(beats_t beats, stream_opts_t o);
  hbd_axis_item it = new;
  it.kind = ITEM_BEATS;
  it.beats = beats;
  it.opt = o;
  return env.stream.push(it);
endfunction

function automatic void send_idle(int cycles);
  hbd_axis_item it = new;
  it.kind = ITEM_IDLE;
  it.opt.after = cycles;
  void'(env.stream.push(it));
endfunction

function automatic bit stream_idle();
  return env.stream.idle();
endfunction

class hbd_stream_idle extends hbd_wait_condition;
  virtual function bit met();
    return stream_idle();
  endfunction
endclass

task automatic wait_stream(longint unsigned timeout = 50000000);
  hbd_stream_idle idle = new;
  wait_condition(idle, timeout, "the pixel stream");
endtask

// Number the model gave the item's tuser beat, 0 if none
function automatic int unsigned frame_number(int tag);
  return env.stream.items.exists(tag) ? env.stream.items[tag].frame_num : 0;
endfunction

// Edge of the item's last transferred beat
function automatic longint unsigned last_beat_edge(int tag);
  return env.stream.items.exists(tag) ? env.stream.items[tag].last_edge : 0;
endfunction

function automatic longint unsigned beats_transferred();
  return env.stream.beats_total;
endfunction

function automatic longint unsigned tready_low_cycles();
  return env.stream.tready_low;
endfunction

// RESET
// rst_n low for cycles edges. Release beats, when given, are driven back to
// back from edge r, the first edge at which rst_n is sampled high. The first
// APB access completes at edge r + 5, or at r + 3 with early_apb.
task automatic reset_with(int cycles, beats_t beats, bit early_apb);
  if (cycles <= 0 || env.in_reset || env.pulse_due) begin
    check_fail($sformatf("reset of %0d edges asked for during a reset", cycles));
    return;
  end
  env.release_beats = beats;
  env.stream_early = beats.size() != 0;
  env.apb_early = early_apb;
  env.rst_left = cycles;
  do wait_cycles(1); while (!env.in_reset);
  do wait_cycles(1); while (!(env.rst_left == 0 && edge_n >= env.apb.apb_from));
endtask

// A pulse of rst_n in the next cycle that no edge samples low. It falls
// fall_ps and rises rise_ps ahead of the edge after it, which is edge r.
// Release beats and early_apb act as in reset_with.
task automatic reset_pulse(int fall_ps, int rise_ps, beats_t beats, bit early_apb);
  if (rise_ps < 1 || fall_ps <= rise_ps || longint'(fall_ps) > longint'(env.period_ps) - 2 ||
      env.in_reset || env.rst_left != 0) begin
    check_fail($sformatf("pulse from %0d ps to %0d ps ahead of an edge asked for in a cycle of %0d ps or during a reset",
                         fall_ps, rise_ps, env.period_ps));
    return;
  end
  env.release_beats = beats;
  env.stream_early = beats.size() != 0;
  env.apb_early = early_apb;
  env.pulse_fall_ps = fall_ps;
  env.pulse_rise_ps = rise_ps;
  env.pulse_due = 1'b1;
  do wait_cycles(1); while (env.pulse_due || edge_n < env.apb.apb_from);
endtask

// Stream item of the last release beats, for last_beat_edge()
function automatic int release_item();
  return env.release_tag;
endfunction

function automatic longint unsigned reset_pulses();
  return env.pulses;
endfunction

task automatic reset(int cycles);
  beats_t none;
  reset_with(cycles, none, 1'b0);
endtask

// Edge r of the last release
function automatic longint unsigned release_edge();
  return env.released_at;
endfunction

// Later resets move the fall and the rise of rst_n to the given number of ps
// ahead of the edge they act at (0 for 1 ps after the edge before). Edge r
// is still taken as the first edge after the rise.
function automatic void reset_offsets(int fall_ps, int rise_ps);
  env.fall_ps = fall_ps;
  env.rise_ps = rise_ps;
endfunction

function automatic longint unsigned clock_period();
  return env.period_ps;
endfunction

// Ports that a test drives or samples between edges
function automatic virtual hbd_apb_if apb_port();
  return env.apb.vif;
endfunction

function automatic virtual hbd_pins_if pins_port();
  return env.pins;
endfunction

function automatic virtual hbd_axis_if axis_port();
  return env.stream.vif;
endfunction

function automatic virtual hbd_axi_wr_if axi_wr_port();
  return env.records.vif;
endfunction

function automatic virtual hbd_axi_rd_if axi_rd_port();
  return env.rd_vif;
endfunction

// MEMORY AND BUS
function automatic void bus(bus_cfg_t c);
  env.memory.cfg = c;
endfunction

// Memory and model
function automatic void mem_put(int unsigned addr, bytes_t bytes);
  env.memory.put(addr, bytes);
  hbd_tb_mem_write(ref_model, addr, bytes);
endfunction

function automatic bytes_t mem_get(int unsigned addr, int unsigned len);
  return env.memory.get(addr, len);
endfunction

// RRESP resp on these beats, OKAY clears
function automatic void mem_error_resp(int unsigned addr, int unsigned len, int resp);
  env.memory.set_error(addr, len, resp);
  hbd_ref_mem_error(ref_model, addr, len, int'(resp != 0));
endfunction

// RRESP SLVERR on these beats
function automatic void mem_error(int unsigned addr, int unsigned len, bit on);
  mem_error_resp(addr, len, on ? 2 : 0);
endfunction

// BRESP resp on the nth write burst counted from reset
function automatic void fail_write_resp(longint unsigned nth, int resp);
  env.memory.write_faults[nth] = resp & 3;
endfunction

function automatic void fail_write(longint unsigned nth);
  fail_write_resp(nth, 2);
endfunction

// Drops every planned write error
function automatic void fail_write_clear();
  env.memory.write_faults.delete();
endfunction

function automatic longint unsigned writes_seen();
  return env.memory.write_bursts;
endfunction

// Read bursts as accepted on the address channel
function automatic read_bursts_t read_bursts();
  return env.memory.burst_log;
endfunction

// Read beats answered with an error, with the beat's place in its burst
function automatic error_beats_t error_beats_served();
  return env.memory.error_log;
endfunction

function automatic void read_log_clear();
  env.memory.burst_log.delete();
  env.memory.error_log.delete();
endfunction

// Responses that break rules the block must ignore. The plusarg turns off
// the read checker's rlast check for the rest of the run.
function automatic void axi_quirks(int mask);
  env.memory.quirks = mask;
  if ((mask & QUIRK_RLAST) != 0) hbd_tb_plusarg_add("+rlast_free");
endfunction

// rlast driven on a beat that is not its burst's last
function automatic longint unsigned rlast_early_beats();
  return env.memory.rlast_early;
endfunction

// rlast low on a burst's last beat
function automatic longint unsigned rlast_missing_beats();
  return env.memory.rlast_missing;
endfunction

function automatic longint unsigned rid_values_driven();
  return env.memory.rid_driven;
endfunction

function automatic longint unsigned bid_values_driven();
  return env.memory.bid_driven;
endfunction

// Bit 0 holds AWREADY low, bit 1 WREADY low, bit 2 BVALID, until cleared
function automatic void write_hold(int mask);
  env.memory.hold = mask;
endfunction

// RECORDS
// Called for every write response after the model check, in order
function automatic void on_record(hbd_record_hook h);
  env.records.hooks.push_back(h);
endfunction

// The last 1,024 checked records, oldest first
function automatic records_t records_log();
  return env.records.log;
endfunction

function automatic longint unsigned records_checked();
  return env.records.records_total;
endfunction

task automatic ring_setup(int unsigned base, int unsigned slots);
  wr(REG_RING_BASE, base);
  wr(REG_RING_SIZE, slots);
  env.records.ring_rd_sw = 0;
  env.records.ring_wr_checked = 0;
endtask

function automatic bit ring_live(int generation);
  return env.records.ring_on && generation == env.records.ring_generation &&
      env.records.ring_size != 0;
endfunction

// Software-like reader advancing RING_RD, in a thread of its own
task automatic ring_reader(longint unsigned period);
  int generation;
  env.records.ring_on = 1'b1;
  generation = ++env.records.ring_generation;
  fork
    begin
      hbd_record_scoreboard rs = env.records;
      while (ring_live(generation)) begin
        int unsigned wrp;
        bit moved = 1'b0;
        wait_cycles(period);
        if (!ring_live(generation)) break;
        rd_raw(REG_RING_WR, wrp);
        wrp &= 32'hFFFF;
        if (!ring_live(generation)) break;
        // Slots whose record the scoreboard has not taken yet wait for the next
        // pass, so the model never sees a slot freed before it was written.
        while (rs.ring_rd_sw != wrp && rs.ring_rd_sw != rs.ring_wr_checked && wrp < rs.ring_size)
        begin
          bytes_t got = mem_get(rs.ring_base + 256 * rs.ring_rd_sw, 256);
          bit same = rs.ring_shadow.exists(rs.ring_rd_sw);
          if (same) foreach (got[i]) if (got[i] != rs.ring_shadow[rs.ring_rd_sw].b[i]) same = 1'b0;
          `CHECK(same, ("ring slot %0d does not hold the record last written there with OKAY",
                        rs.ring_rd_sw))
          rs.ring_shadow.delete(rs.ring_rd_sw);
          rs.ring_rd_sw = (rs.ring_rd_sw + 1) % rs.ring_size;
          rs.ring_read++;
          moved = 1'b1;
        end
        if (moved && ring_live(generation)) wr(REG_RING_RD, rs.ring_rd_sw);
      end
    end
  join_none
endtask

function automatic void ring_reader_stop();
  env.records.ring_on = 1'b0;
endfunction

function automatic longint unsigned ring_records_read();
  return env.records.ring_read;
endfunction

function automatic bit drained();
  hbd_ref_advance(ref_model, edge_n);
  return hbd_ref_rec_pending(ref_model) == 0 && env.records.deferred.size() == 0 &&
      env.memory.write_idle();
endfunction

class hbd_records_drained extends hbd_wait_condition;
  virtual function bit met();
    return drained();
  endfunction
endclass

// Until the model expects no more records
task automatic drain(longint unsigned timeout);
  hbd_records_drained done = new;
  wait_condition(done, timeout, "every expected record to be written");
endtask

// TRIGGERS AND INTERRUPT
// irq_o at the last edge
function automatic bit irq_level();
  return env.triggers.irq_sampled;
endfunction

function automatic longint unsigned triggers_expected();
  return env.triggers.expected;
endfunction

function automatic longint unsigned triggers_seen();
  return env.triggers.seen;
endfunction

// CASES
function automatic bit have_case(string name);
  return env.cases.have(name);
endfunction

// A case without a manifest fails its check and ends the run with the
// closing line, as no test can go on without it.
function automatic hbd_case load_case(string name);
  hbd_case c = env.cases.load(name);
  if (c == null) begin
    env.final_report();
    hbd_tb_exit(0);
  end
  return c;
endfunction

// MEASUREMENT
// Registers a pixel frame for the accuracy figures. Its tile records are set
// against the double-precision ensemble of the model ID they carry, on the
// model's double features of the frame (32 a tile).
function automatic void measure_frame(int tag, reals_t dbl, int tiles);
  hbd_measured m = new;
  m.dbl = dbl;
  m.tiles = tiles;
  env.measure.by_tag[tag] = m;
  if (env.measure.tiles_fd == 0) env.measure.tiles_fd = $fopen({out_path, "/tiles.bin"}, "wb");
endfunction

// Makes a model's records and tile figures known by its ID, and writes its
// records out for the onnxruntime check after the run.
function automatic void onnx_register(hbd_ensemble e);
  env.measure.onnx_models[e.model_id] = e.npz;
  env.measure.ensembles[e.model_id] = e;
endfunction

function automatic void report_figures(bit enforce);
  hbd_measure ms = env.measure;
  longint unsigned features, rounded, tiles, tiles_agree, frames, frames_agree, disagreements;
  real max_err;
  int max_slot;
  real share, agree;
  int jobs;
  hbd_tb_get_stats(ref_model, features, rounded, max_err, max_slot, tiles, tiles_agree, frames,
                   frames_agree, disagreements);
  share = features != 0 ? 100.0 * real'(rounded) / real'(features) : 0.0;
  info($sformatf("FIGURE features compared %0d, correctly rounded %0d (%.4f %%), largest error %.4f LSB (slot %0d)",
                 features, rounded, share, max_err, max_slot));
  agree = ms.tiles_measured != 0 ? 100.0 * real'(ms.tiles_agree) / real'(ms.tiles_measured) : 0.0;
  info($sformatf("FIGURE tile-frame decisions %0d, equal to the double-precision ensemble %0d (%.4f %%), %0d disagreements",
                 ms.tiles_measured, ms.tiles_agree, agree, ms.disagreements.size()));
  foreach (ms.disagreements[i])
    info($sformatf("FIGURE disagreement frame %0d tile %0d: class %0d/%0d hit %0d/%0d, nearest feature-to-threshold distance %.6f LSB",
                   ms.disagreements[i].frame, ms.disagreements[i].tile, ms.disagreements[i].cls,
                   ms.disagreements[i].cls_dbl, ms.disagreements[i].hit,
                   ms.disagreements[i].hit_dbl, ms.disagreements[i].distance));
  check(features > 0, "no feature was measured");
  check(ms.tiles_measured > 0, "no tile decision was measured");
  foreach (ms.disagreements[i])
    `CHECK(ms.disagreements[i].distance <= 1.0,
           ("disagreement at frame %0d tile %0d has no feature within 1 LSB of a threshold (%.6f)",
            ms.disagreements[i].frame, ms.disagreements[i].tile, ms.disagreements[i].distance))
  if (enforce) begin
    `CHECK(share >= 99.9, ("correctly rounded share %.4f %% below the 99.9 %% target", share))
    `CHECK(max_err <= 1.0, ("largest feature error %.4f LSB above the 1 LSB target", max_err))
    `CHECK(agree >= 99.9, ("decision agreement %.4f %% below the 99.9 %% target", agree))
  end
  if (ms.tiles_fd != 0) $fflush(ms.tiles_fd);
  jobs = $fopen({out_path, "/onnx_jobs.txt"}, "w");
  if (jobs != 0) begin
    foreach (ms.onnx_models[id]) $fwrite(jobs, "%0d %s\n", id, ms.onnx_models[id]);
    $fwrite(jobs, "enforce %0d\n", enforce);
    $fclose(jobs);
  end
  foreach (ms.record_fds[id]) if (ms.record_fds[id] != 0) $fflush(ms.record_fds[id]);
endfunction
