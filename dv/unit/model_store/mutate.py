#!/usr/bin/env python3
"""Plant one bug at a time in a copy of the model store sources and run the unit test."""

import os
import re
import shutil
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
HERE = os.path.join(ROOT, "dv", "unit", "model_store")
WORK = os.path.join(ROOT, "build", "store", "mutants")
SOURCES = ["hbd_fifo.v", "hbd_crc32.v", "hbd_secded_enc.v", "hbd_secded_dec.v",
           "hbd_loader.v", "hbd_scrubber.v", "hbd_model_store.v", "hbd_axi_rd.v"]
BUILDS = {
    "small": (["-GPIXEL_W=12", "-GTILE_MAX=64", "-GLANES=4", "-GTREES=64", "-GDEPTH=4"], 64, 4),
    "default": (["-GPIXEL_W=16", "-GTILE_MAX=512", "-GLANES=16", "-GTREES=256", "-GDEPTH=6"],
                256, 6),
}

# name, file, text, replacement, build (small unless named)
MUTANTS = [
    ("target_before_swap", "hbd_model_store.v",
     "live_done[0] ? 1'b1 : live_done[1] ? 1'b0 : (state_done[1] == BANK_READY)",
     "(state_q[0] == BANK_LIVE) ? 1'b1 : (state_q[1] == BANK_LIVE) ? 1'b0 : "
     "(state_q[1] == BANK_READY)"),
    ("retire_on_old_count", "hbd_model_store.v",
     "(state_load == BANK_RETIRING && frames_next[b] == FRAMES_ZERO)",
     "(state_load == BANK_RETIRING && frames_q[b] == FRAMES_ZERO)"),
    ("release_ignored", "hbd_model_store.v",
     "wire dec_release = mom_release_valid", "wire dec_release = 1'b0 && mom_release_valid"),
    ("retiring_not_waited", "hbd_model_store.v",
     "(target_state == BANK_EMPTY || target_state == BANK_READY)",
     "(target_state != BANK_LIVE)"),
    ("rresp_ignored", "hbd_loader.v",
     "wire beat_fail = take && head_err;", "wire beat_fail = 1'b0;"),
    ("crc_ignored", "hbd_loader.v",
     "code_q <= crc_match ? LERR_NONE : LERR_CRC;", "code_q <= LERR_NONE;"),
    ("classes_zero_accepted", "hbd_loader.v",
     "(word0 == 32'd0) || (word0 > CLASSES_V)", "(word0 > CLASSES_V)"),
    ("bases23_unchecked", "hbd_loader.v",
     "hdr_code = bases23_bad ? LERR_CLASSES : LERR_NONE;", "hdr_code = LERR_NONE;"),
    ("length_unchecked", "hbd_loader.v",
     "fail_q <= (start_len != IMG_BYTES_V);", "fail_q <= 1'b0;"),
    ("inject_lane_ignored", "hbd_loader.v",
     "(inj_word[1:0] == w)", "(w == 0)"),
    ("slot_before_group", "hbd_loader.v",
     "wire group_last = (group_q == GROUP_LAST);", "wire group_last = 1'b1;", "default"),
    ("drop_ignored", "hbd_scrubber.v",
     "assign rewrite_sel  = rw_live[rw_head_q] && !load_cmd;",
     "assign rewrite_sel  = rw_valid[rw_head_q] && !load_cmd;"),
    ("scrub_no_writeback", "hbd_scrubber.v",
     "ck_fix = ck_keep && dec_single;", "ck_fix = 1'b0;"),
    ("scrub_one_word_open", "hbd_scrubber.v",
     "(open_q != OPS_FULL)", "(open_q == {OPS_W{1'b0}})"),
    ("page_split_removed", "hbd_axi_rd.v",
     "left_small ? left_q[c][LEN_W-1:0] : page_cap;",
     "left_small ? left_q[c][LEN_W-1:0] : LEN_MAX;"),
    ("abort_no_drain", "hbd_axi_rd.v",
     "(drain_q[c] || abort[c]) && (outstanding_next != {OUT_W{1'b0}});", "1'b0;"),
    ("owner_lost", "hbd_axi_rd.v",
     "{grant_last, grant_arlen, grant_owner}", "{grant_last, grant_arlen, 1'b0}"),
    ("arcache_wrong", "hbd_axi_rd.v",
     "localparam [3:0] CACHE_MODIFIABLE = 4'b0011;", "localparam [3:0] CACHE_MODIFIABLE = 4'b0010;"),
]


def run(name, file, text, replacement, build_name="small"):
    params, _trees, _depth = BUILDS[build_name]
    folder = os.path.join(WORK, name)
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(os.path.join(folder, "rtl"))
    for source in SOURCES:
        shutil.copy(os.path.join(ROOT, "rtl", source), os.path.join(folder, "rtl", source))
    path = os.path.join(folder, "rtl", file)
    with open(path) as handle:
        original = handle.read()
    if original.count(text) != 1:
        return "NOT APPLIED"
    with open(path, "w") as handle:
        handle.write(original.replace(text, replacement))
    build = ["verilator", "--binary", "--timing", "--assert", "-j", "2",
             "--x-initial", "unique", "--x-assign", "unique", "--unroll-count", "4", "-Irtl/include",
             "--top-module", "tb_model_store"] + params + [
             "--output-split", "8000", "--output-split-cfuncs", "200",
             "--Mdir", os.path.join(folder, "obj"), "-o", "tb", "-CFLAGS", "-O1"]
    build += [os.path.join(folder, "rtl", s) for s in SOURCES]
    build += ["dv/bind/hbd_fifo_checker.sv", "dv/bind/hbd_model_store_checker.sv",
              "dv/bind/hbd_axi_rd_checker.sv", os.path.join(HERE, "tb_model_store.sv")]
    with open(os.path.join(folder, "build.log"), "w") as log:
        if subprocess.call(build, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT) != 0:
            return "BUILD FAILED"
    sim = [os.path.join(folder, "obj", "tb"), "+verilator+seed+1", "+verilator+rand+reset+2",
           "+verilator+error+limit+1000000",
           "+images=" + os.path.join(WORK, "images_" + build_name)]
    with open(os.path.join(folder, "sim.log"), "w") as log:
        status = subprocess.call(sim, cwd=ROOT, stdout=log, stderr=subprocess.STDOUT)
    with open(os.path.join(folder, "sim.log")) as log:
        text = log.read()
    lines = re.findall(r"^\d+ passed, \d+ failed$", text, re.M)
    summary = lines[-1] if lines else "no summary line"

    # Assertion and $error reports ahead of the testbench's summary, as run.sh counts them
    first = re.search(r"^\d+ passed, \d+ failed$", text, re.M)
    errors = len(re.findall(r"%Error", text[:first.start()] if first else text))
    if errors:
        summary += ", %d assertion or $error reports" % errors
    return ("killed" if status != 0 or errors else "SURVIVED") + " (" + summary + ")"


def main():
    os.makedirs(WORK, exist_ok=True)
    for build_name, (_params, trees, depth) in BUILDS.items():
        subprocess.check_call([sys.executable, os.path.join(HERE, "make_images.py"), "--trees",
                               str(trees), "--depth", str(depth), "--out",
                               os.path.join(WORK, "images_" + build_name)])
    wanted = sys.argv[1:]
    results = []
    for mutant in MUTANTS:
        if wanted and mutant[0] not in wanted:
            continue
        result = run(*mutant)
        print("%s: %s" % (mutant[0], result), flush=True)
        results.append(result)
    return 0 if all(r.startswith("killed") for r in results) else 1


if __name__ == "__main__":
    sys.exit(main())
