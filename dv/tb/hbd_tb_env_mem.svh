// MEMORY BEHIND BOTH AXI SLAVES
typedef struct {
  int unsigned addr;
  byte unsigned bytes[256];
  int resp;
} response_t;

class hbd_write_burst;
  bit [127:0] data[$];
  bit [15:0] strb[$];
endclass

class hbd_memory;
  bit [127:0] words[int unsigned];  // 16-byte beats by address / 16
  int error_beats[int unsigned];  // beat address and its RRESP
  read_burst_t burst_log[$];
  error_beat_t error_log[$];
  int rd_beat;  // place of the beat being answered in its burst
  int rd_beats;
  bus_cfg_t cfg = bus_config();

  hbd_write_burst w_cur = new;
  hbd_write_burst w_done[$];
  response_t b_queue[$];
  longint unsigned write_bursts;
  int write_faults[longint unsigned];  // write burst number and its BRESP
  int quirks;
  longint unsigned rlast_early;
  longint unsigned rlast_missing;
  longint unsigned rid_driven;
  longint unsigned bid_driven;
  int hold;  // bit 0 AWREADY low, bit 1 WREADY low, bit 2 BVALID held

  // STORAGE
  function byte unsigned get_byte(int unsigned addr);
    bit [127:0] word;
    if (!words.exists(addr >> 4)) return 8'd0;
    word = words[addr>>4];
    return word[8*addr[3:0]+:8];
  endfunction

  function void put_byte(int unsigned addr, byte unsigned value);
    bit [127:0] word;
    if (words.exists(addr >> 4)) word = words[addr>>4];
    else word = '0;
    word[8*addr[3:0]+:8] = value;
    words[addr>>4] = word;
  endfunction

  function void put(int unsigned addr, const ref bytes_t bytes);
    foreach (bytes[i]) put_byte(addr + i, bytes[i]);
  endfunction

  function bytes_t get(int unsigned addr, int unsigned len);
    bytes_t out = new[len];
    foreach (out[i]) out[i] = get_byte(addr + i);
    return out;
  endfunction

  function void set_error(int unsigned addr, int unsigned len, int resp);
    for (longint unsigned a = longint'(addr & ~32'hF); a < longint'(addr) + longint'(len); a += 16)
    begin
      if (resp != 0) error_beats[int'(a)] = resp & 3;
      else error_beats.delete(int'(a));
    end
  endfunction

  // READY, LATENCY AND QUIRKS
  function bit ready(int channel);
    real p = channel == CH_AR ? cfg.ar : channel == CH_R ? cfg.r : channel == CH_AW ? cfg.aw : cfg.w;
    if (p >= 1.0) return 1'b1;
    return rand_unit() < p;
  endfunction

  function int rd_latency();
    return rand_range(cfg.rd_lat_min, cfg.rd_lat_max);
  endfunction

  function int wr_latency();
    return rand_range(cfg.wr_lat_min, cfg.wr_lat_max);
  endfunction

  // A wrong rlast on about half of the beats, and response IDs 1 to 15
  function bit rlast(bit last);
    if ((quirks & QUIRK_RLAST) == 0 || rand_unit() < 0.5) return last;
    if (last) rlast_missing++;
    else rlast_early++;
    return !last;
  endfunction

  function int resp_id(int channel);
    bit read = channel == CH_R;
    if ((quirks & (read ? QUIRK_RID : QUIRK_BID)) == 0) return 0;
    if (read) rid_driven++;
    else bid_driven++;
    return rand_range(1, 15);
  endfunction

  // READ SLAVE
  function void rd_burst(int addr, int len);
    burst_log.push_back('{addr: addr, beats: len + 1});
  endfunction

  function void rd_position(int beat, int len);
    rd_beat = beat;
    rd_beats = len + 1;
  endfunction

  function int read(int unsigned addr, output bit [127:0] data);
    int unsigned a = addr & ~32'hF;
    data = words.exists(a >> 4) ? words[a>>4] : '0;
    if (!error_beats.exists(a)) return 0;
    error_log.push_back('{addr: a, beat: rd_beat, beats: rd_beats, resp: error_beats[a]});
    return error_beats[a];
  endfunction

  // WRITE SLAVE
  function void wbeat(bit [127:0] data, bit [15:0] strb, bit last);
    w_cur.data.push_back(data);
    w_cur.strb.push_back(strb);
    if (last) begin
      w_done.push_back(w_cur);
      w_cur = new;
    end
  endfunction

  function int wburst(int unsigned addr);
    hbd_write_burst raw;
    response_t r;
    int resp;
    if (w_done.size() == 0) begin
      check(0, "write burst answered with no data in the memory model");
      return 0;
    end
    raw = w_done.pop_front();
    write_bursts++;
    resp = write_faults.exists(write_bursts) ? write_faults[write_bursts] : 0;
    r.addr = addr;
    r.resp = resp;
    r.bytes = '{default: 8'd0};
    foreach (raw.data[b]) begin
      bit [127:0] data = raw.data[b];
      bit [15:0] strb = raw.strb[b];
      int unsigned beat_addr = addr + 16 * b;
      for (int i = 0; i < 16; i++) if (16 * b + i < 256) r.bytes[16*b+i] = data[8*i+:8];
      if (resp == 0) begin
        if (strb == 16'hFFFF && beat_addr[3:0] == 0) words[beat_addr>>4] = data;
        else for (int i = 0; i < 16; i++) if (strb[i]) put_byte(beat_addr + i, data[8*i+:8]);
      end
    end
    b_queue.push_back(r);
    return resp;
  endfunction

  function void wr_reset();
    w_cur = new;
    w_done.delete();
    b_queue.delete();
  endfunction

  function bit write_idle();
    return b_queue.size() == 0 && w_cur.data.size() == 0 && w_done.size() == 0;
  endfunction
endclass
