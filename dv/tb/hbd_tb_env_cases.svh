// FILES
function automatic bytes_t read_file(string path);
  bytes_t out;
  byte unsigned chunk[4096];
  int fd;
  int size;
  int at = 0;
  fd = $fopen(path, "rb");
  if (fd == 0) return out;
  void'($fseek(fd, 0, 2));
  size = $ftell(fd);
  void'($rewind(fd));
  out = new[size > 0 ? size : 0];
  while (at < size) begin
    int got = $fread(chunk, fd);
    if (got <= 0) break;
    for (int i = 0; i < got && at < size; i++) out[at++] = chunk[i];
  end
  $fclose(fd);
  if (at < size) out = new[at] (out);
  return out;
endfunction

// STAGING FOR THE MODEL
function automatic chandle stage_bytes(const ref bytes_t data);
  chandle b = hbd_tb_buf_new(data.size());
  foreach (data[i]) hbd_tb_buf_set8(b, i, data[i]);
  return b;
endfunction

function automatic chandle stage_pixels(const ref shortint unsigned pix[]);
  chandle b = hbd_tb_buf_new(2 * pix.size());
  foreach (pix[i]) hbd_tb_buf_set16(b, i, pix[i]);
  return b;
endfunction

function automatic chandle stage_reals(const ref reals_t values);
  chandle b = hbd_tb_buf_new(8 * values.size());
  foreach (values[i]) hbd_tb_buf_set_real(b, i, values[i]);
  return b;
endfunction

// MODEL CALLS ON VARIABLE BUFFERS
function automatic int unsigned hbd_tb_crc32(bytes_t data);
  chandle b = stage_bytes(data);
  int unsigned crc = hbd_tb_buf_crc32(b, data.size());
  hbd_tb_buf_free(b);
  return crc;
endfunction

function automatic int hbd_tb_image_check(bytes_t img, int trees, int depth);
  chandle b = stage_bytes(img);
  int cause = hbd_tb_buf_image_check(b, img.size(), trees, depth);
  hbd_tb_buf_free(b);
  return cause;
endfunction

function automatic int hbd_tb_image_causes(bytes_t img, int trees, int depth);
  chandle b = stage_bytes(img);
  int causes = hbd_tb_buf_image_causes(b, img.size(), trees, depth);
  hbd_tb_buf_free(b);
  return causes;
endfunction

function automatic void hbd_tb_mem_write(chandle r, int unsigned addr, bytes_t data);
  chandle b = stage_bytes(data);
  hbd_tb_buf_mem_write(r, addr, b, data.size());
  hbd_tb_buf_free(b);
endfunction

function automatic longint unsigned hbd_tb_frame(chandle r, longint unsigned c0, hbd_frame f,
                                                 int gap);
  chandle b = stage_pixels(f.pix);
  longint unsigned last = hbd_tb_buf_frame(r, c0, b, f.w, f.h, gap);
  hbd_tb_buf_free(b);
  return last;
endfunction

// Features of every tile of one accepted frame; feat and dbl hold 32 values a tile
function automatic int hbd_tb_fe_frame(chandle fe, hbd_frame f, int pixel_w, int tile_log2,
                                       int x0, int y0, int tiles_x, int tiles_y,
                                       shortint unsigned pedestal, shortint unsigned sat_level,
                                       shortint unsigned bright_thr, int hist_reset,
                                       output int feat[], output int unsigned flags[],
                                       output reals_t dbl);
  int n = tiles_x * tiles_y;
  chandle pix = stage_pixels(f.pix);
  chandle feat_buf = hbd_tb_buf_new(4 * 32 * n);
  chandle flag_buf = hbd_tb_buf_new(4 * n);
  chandle dbl_buf = hbd_tb_buf_new(8 * 32 * n);
  int tiles = hbd_tb_buf_fe_frame(fe, pix, f.w, pixel_w, tile_log2, x0, y0, tiles_x, tiles_y,
                                  pedestal, sat_level, bright_thr, hist_reset, feat_buf, flag_buf,
                                  dbl_buf);
  feat = new[32 * n];
  flags = new[n];
  dbl = new[32 * n];
  foreach (feat[i]) feat[i] = hbd_tb_buf_get32(feat_buf, i);
  foreach (flags[i]) flags[i] = hbd_tb_buf_get32(flag_buf, i);
  foreach (dbl[i]) dbl[i] = hbd_tb_buf_get_real(dbl_buf, i);
  hbd_tb_buf_free(pix);
  hbd_tb_buf_free(feat_buf);
  hbd_tb_buf_free(flag_buf);
  hbd_tb_buf_free(dbl_buf);
  return tiles;
endfunction

function automatic chandle hbd_tb_ens_from_image(bytes_t img, int trees, int depth,
                                                 output int rc);
  chandle b = stage_bytes(img);
  chandle e = hbd_tb_ens_new(b, img.size(), trees, depth, rc);
  hbd_tb_buf_free(b);
  return e;
endfunction

function automatic int hbd_tb_ens_set_splits(chandle e, reals_t split);
  chandle b = stage_reals(split);
  int rc = hbd_tb_buf_ens_set_splits(e, b, split.size());
  hbd_tb_buf_free(b);
  return rc;
endfunction

// CASE LOADER
class hbd_case_loader;
  hbd_case store[string];

  function bit have(string name);
    int fd = $fopen({cases_dir, "/", name, "/case.txt"}, "r");
    if (fd == 0) return 1'b0;
    $fclose(fd);
    return 1'b1;
  endfunction

  // Returns null when the case has no manifest
  function hbd_case load(string name);
    hbd_case c;
    int fd;
    string line;
    if (store.exists(name)) return store[name];
    c = new;
    c.name = name;
    c.dir = {cases_dir, "/", name};
    fd = $fopen({c.dir, "/case.txt"}, "r");
    if (fd == 0) begin
      check_fail($sformatf("case %s: no manifest in %s", name, c.dir));
      return null;
    end
    while ($fgets(line, fd) != 0) begin
      string key;
      if ($sscanf(line, "%s", key) != 1) continue;
      if (key == "width") begin
        void'($sscanf(line, "%s %d", key, c.width));
      end else if (key == "height") begin
        void'($sscanf(line, "%s %d", key, c.height));
      end else if (key == "pixel_w") begin
        void'($sscanf(line, "%s %d", key, c.pixel_w));
      end else if (key == "set") begin
        string k;
        longint v;
        if ($sscanf(line, "%s %s %d", key, k, v) == 3) c.set[k] = v;
      end else if (key == "frame") begin
        string file, kind;
        bytes_t bytes;
        hbd_frame fr;
        void'($sscanf(line, "%s %s %s", key, file, kind));
        fr = new(c.width, c.height);
        bytes = read_file({c.dir, "/", file});
        `CHECK(bytes.size() == c.width * c.height * 2, ("case %s: frame file %s", name, file))
        for (int i = 0; i < fr.pix.size() && 2 * i + 1 < bytes.size(); i++)
          fr.pix[i] = {bytes[2*i+1], bytes[2*i]};
        c.frames.push_back(fr);
        c.frame_kind.push_back(kind);
      end else if (key == "ensemble") begin
        hbd_ensemble e = new;
        string image, npz, splits;
        int rc;
        int fields;
        fields = $sscanf(line, "%s %s %s %d %d %d %d %d %d %s", key, image, npz, e.model_id,
                         e.classes, e.thr[0], e.thr[1], e.thr[2], e.thr[3], splits);
        e.image = read_file({c.dir, "/", image});
        e.npz = {c.dir, "/", npz};
        e.ens = hbd_tb_ens_from_image(e.image, build.trees, build.depth, rc);
        `CHECK(rc == 0, ("case %s: ensemble image %s refused by the model", name, image))

        // real thresholds for the double-precision ensemble, when the case has them
        if (rc == 0 && fields >= 10) begin
          bytes_t raw = read_file({c.dir, "/", splits});
          reals_t split = new[raw.size() / 8];
          foreach (split[i]) begin
            bit [63:0] bits;
            for (int k = 0; k < 8; k++) bits[8*k+:8] = raw[8*i+k];
            split[i] = $bitstoreal(bits);
          end
          `CHECK(raw.size() % 8 == 0 && hbd_tb_ens_set_splits(e.ens, split) == 0,
                 ("case %s: thresholds %s do not fit the image", name, splits))
        end
        c.ens.push_back(e);
      end else if (key == "broken") begin
        string kind, file;
        int cause;
        void'($sscanf(line, "%s %s %s %d", key, kind, file, cause));
        c.broken_image[kind] = read_file({c.dir, "/", file});
        c.broken_cause[kind] = cause;
      end else if (key == "inject") begin
        string file;
        void'($sscanf(line, "%s %s %d %d", key, file, c.inj_frames, c.inj_tiles));
        c.inject = read_file({c.dir, "/", file});
      end
    end
    $fclose(fd);
    store[name] = c;
    return c;
  endfunction
endclass

// DOUBLE FEATURES FOR THE FIGURES
// Follows the block's history over accepted frames with the model's frame
// helper, so every tile record can be set against the double ensemble.
class hbd_feature_chain;
  chandle fe;

  function new();
    fe = hbd_ref_fe_new();
  endfunction

  function void free();
    if (fe != null) hbd_ref_fe_free(fe);
    fe = null;
  endfunction

  function reals_t frame(hbd_case c, hbd_frame f, bit hist_reset, output int tiles);
    int feat[];
    int unsigned flags[];
    reals_t dbl;
    tiles = int'(c.value("tiles_x") * c.value("tiles_y"));
    void'(hbd_tb_fe_frame(fe, f, build.pixel_w, int'(c.value("tile_log2")),
                          int'(c.value("grid_x0")), int'(c.value("grid_y0")),
                          int'(c.value("tiles_x")), int'(c.value("tiles_y")),
                          16'(c.value("pedestal")), 16'(c.value("sat_level")),
                          16'(c.value("bright_thr")), int'(hist_reset), feat, flags, dbl));
    return dbl;
  endfunction
endclass

// MEASUREMENT
class hbd_measured;
  reals_t dbl;
  int tiles;
endclass

typedef struct {
  int unsigned frame;
  int tile, cls, cls_dbl, hit, hit_dbl;
  real distance;
} disagreement_t;

class hbd_measure;
  hbd_ensemble ensembles[int unsigned];
  hbd_measured by_tag[int];
  hbd_measured by_frame[int unsigned];
  longint unsigned tiles_measured;
  longint unsigned tiles_agree;
  disagreement_t disagreements[$];
  string onnx_models[int unsigned];
  int tiles_fd;
  int record_fds[int unsigned];

  function void frame_started(int tag, int unsigned frame);
    if (!by_tag.exists(tag)) return;
    by_frame[frame] = by_tag[tag];
    by_tag.delete(tag);
  endfunction

  function void write_u32(int fd, int unsigned v);
    $fwrite(fd, "%u", v);
  endfunction

  function void write_real(int fd, real v);
    $fwrite(fd, "%u", $realtobits(v));
  endfunction

  // Tile records set against the double-precision ensemble of their model ID
  function void measure_record(record_t rec);
    int unsigned flags = (rec.w[0] >> 8) & 32'hFF;
    hbd_measured m;
    hbd_ensemble e;
    int tile;
    int feat[32];
    real dbl[32];
    longint sd[4];
    longint margin;
    real min_dist;
    real distance;
    int cls_dbl, hit_dbl, cls, hit;
    if (!rec.okay || (rec.w[0] & 32'hFF) != 1) return;
    if ((flags & 32'h83) != 0) return;  // injected, invalid or no model
    if (!by_frame.exists(rec.w[1])) return;
    m = by_frame[rec.w[1]];
    tile = int'((rec.w[0] >> 16) & 32'h3F);
    if (tile >= m.tiles || !ensembles.exists(rec.w[4])) return;
    e = ensembles[rec.w[4]];
    for (int i = 0; i < 32; i++) begin
      feat[i] = int'(rec.w[16+i]);
      dbl[i] = m.dbl[32*tile+i];
    end
    margin = 0;
    hbd_ref_ens_score_dbl(e.ens, dbl, sd, min_dist);
    cls_dbl = hbd_ref_tile_winner(sd, e.thr, e.classes, margin);
    hit_dbl = int'(margin >= 0);
    cls = int'((rec.w[0] >> 24) & 3);
    hit = int'((flags >> 2) & 1);
    distance = hbd_ref_ens_diverge(e.ens, feat, dbl);
    tiles_measured++;
    if (cls == cls_dbl && hit == hit_dbl) tiles_agree++;
    else
      disagreements.push_back('{frame: rec.w[1], tile: tile, cls: cls, cls_dbl: cls_dbl,
                                hit: hit, hit_dbl: hit_dbl, distance: distance});
    if (tiles_fd != 0) begin
      write_u32(tiles_fd, e.model_id);
      write_u32(tiles_fd, rec.w[1]);
      write_u32(tiles_fd, tile);
      write_u32(tiles_fd, cls);
      write_u32(tiles_fd, hit);
      for (int i = 0; i < 32; i++) write_u32(tiles_fd, feat[i]);
      for (int i = 0; i < 32; i++) write_real(tiles_fd, dbl[i]);
      write_real(tiles_fd, distance);
    end
  endfunction

  // Records of a registered model go out for the onnxruntime check
  function void dump_record(record_t rec);
    int unsigned id = rec.w[4];
    if (!rec.okay || !onnx_models.exists(id)) return;
    if (!record_fds.exists(id) || record_fds[id] == 0)
      record_fds[id] = $fopen($sformatf("%s/records_%0d.bin", out_path, id), "wb");
    if (record_fds[id] != 0) for (int i = 0; i < 64; i++) write_u32(record_fds[id], rec.w[i]);
  endfunction

  function void close();
    foreach (record_fds[id]) if (record_fds[id] != 0) $fclose(record_fds[id]);
    record_fds.delete();
    if (tiles_fd != 0) $fclose(tiles_fd);
    tiles_fd = 0;
  endfunction
endclass

class hbd_measure_hook extends hbd_record_hook;
  hbd_measure measure;
  function new(hbd_measure measure);
    this.measure = measure;
  endfunction
  virtual function void seen(record_t r);
    measure.measure_record(r);
  endfunction
endclass

class hbd_dump_hook extends hbd_record_hook;
  hbd_measure measure;
  function new(hbd_measure measure);
    this.measure = measure;
  endfunction
  virtual function void seen(record_t r);
    measure.dump_record(r);
  endfunction
endclass
