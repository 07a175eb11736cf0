#!/usr/bin/env python3
import glob
import os
import re
import subprocess
import sys

TARGET = 0.90
RESULT = re.compile(r"^(?:[A-Za-z0-9_]+: )?([0-9]+) passed, ([0-9]+) failed$")
ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
UNCOVERED = "UNCOVERED RTL (lines whose statements did not all run, and arms never taken)"


# DATA FILE
def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        header = data.readline()
        if not header.startswith("# SystemC::Coverage"):
            raise ValueError(f"{path}: not a coverage data file")
        for number, text in enumerate(data, 2):
            text = text.rstrip("\n")
            match = re.match(r"^C '(.*)' ([0-9]+)$", text)
            if not match:
                raise ValueError(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01")[1:]:
                key, _, value = item.partition("\x02")
                fields[key] = value
            fields["count"] = int(match.group(2))
            points.append((match.group(1), fields))
    return points


def span(fields):
    lines = set()
    for item in filter(None, fields.get("S", "").split(",")):
        first, _, last = item.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def ranges(lines):
    items, lines = [], sorted(lines)
    while lines:
        first = last = lines.pop(0)
        while lines and lines[0] == last + 1:
            last = lines.pop(0)
        items.append(f"{first}-{last}" if last > first else f"{first}")
    return ",".join(items)


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f} %" if total else "    n/a"


def meets(hit, total):
    return total == 0 or hit >= TARGET * total


# RUNS
def run_table(out, known):
    rows = []
    for text in open(os.path.join(out, "runs.txt")):
        name, build, suite = text.split()
        build_rc = read(os.path.join(out, "status", build + ".build"))
        run_rc = read(os.path.join(out, "status", name + ".run"))
        log = os.path.join(out, "logs", name + ".log")
        lines = open(log, errors="replace").read().splitlines() if os.path.exists(log) else []
        results = [RESULT.match(line) for line in lines]
        results = [match for match in results if match]
        errors = sum(1 for line in lines if line.startswith(("%Error", "%Fatal")))
        data = os.path.join(out, "data", name + ".dat")
        if build_rc != "0":
            note = "build failed"
        elif not os.path.exists(data):
            note = f"no coverage data (exit {run_rc})"
        elif run_rc == "124":
            note = "wall-clock time-out"
        elif not results:
            note = f"no result line (exit {run_rc})"
        elif results[-1].group(2) != "0" or run_rc != "0" or errors:
            note = f"test failed (exit {run_rc}, {errors} error lines)"
        else:
            note = ""
        if note and suite in known:
            note += " (known issue)"
        line = results[-1].group(0) if results else "-"
        rows.append((name, line, note, os.path.exists(data)))
    return rows


def read(path):
    try:
        return open(path).read().strip()
    except OSError:
        return "missing"


# EXCLUSIONS
def read_exclusions(path, root):
    entries, problems = [], []
    for number, text in enumerate(open(path), 1):
        if not text.strip():
            continue
        parts = [part.strip() for part in text.split("|", 2)]
        match = re.match(r"^(rtl/[A-Za-z0-9_]+\.v):([0-9]+)(?:-([0-9]+))?(?: +([a-z_]+))?$",
                         parts[0])
        if len(parts) != 3 or not match or not parts[1] or not parts[2]:
            problems.append(f"exclusions line {number}: not 'file:line[-line] [arm] | text | reason'")
            continue
        name, first = match.group(1), int(match.group(2))
        last = int(match.group(3) or first)
        source = os.path.join(root, name)
        lines = open(source).read().splitlines() if os.path.exists(source) else []
        if first > len(lines) or parts[1] not in lines[first - 1]:
            problems.append(f"exclusion {name}:{first}: line no longer reads '{parts[1]}'")
            continue
        entries.append({"file": name, "first": first, "last": last, "arm": match.group(4),
                        "text": parts[1], "reason": parts[2], "points": 0, "hits": 0})
    return entries, problems


def excluded_by(entries, name, line, comment):
    for entry in entries:
        if entry["file"] == name and entry["first"] <= line <= entry["last"] \
                and entry["arm"] in (None, comment):
            return entry
    return None


# VERILATOR_COVERAGE
def tool(*arguments):
    result = subprocess.run(["verilator_coverage", *arguments], capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError("verilator_coverage " + " ".join(arguments[:2]) + " failed:\n"
                           + result.stdout + result.stderr)
    return result.stdout


def main():
    out, exclusion_path = sys.argv[1], sys.argv[2]
    root = os.getcwd()
    report = []
    failed = []
    known_failed = 0
    passed = 0
    known = set()
    if os.path.exists("dv/known_failures.txt"):
        known = {text.strip() for text in open("dv/known_failures.txt")
                 if text.strip() and not text.startswith("#")}

    def say(text=""):
        report.append(text)

    # RUN RESULTS
    say("RUNS")
    rows = run_table(out, known)
    for name, line, note, _ in rows:
        say(f"  {name:28} {line:28} {note or 'ok'}")
        if note:
            failed.append(f"run {name}: {note}")
            known_failed += note.endswith("(known issue)")
        else:
            passed += 1
    for status in sorted(glob.glob(os.path.join(out, "status", "inputs_*.build"))):
        if read(status) != "0":
            failed.append(f"input generator {os.path.basename(status)[:-6]} failed")
    say()

    # MERGE
    data = sorted(os.path.join(out, "data", name + ".dat") for name, _, _, has in rows if has)
    if not data:
        print("no coverage data was written")
        print(f"{passed} passed, {len(failed) + 1} failed")
        return 1
    merged = os.path.join(out, "merged.dat")
    tool("--write", merged, *data)
    points = read_points(merged)

    rtl_files = sorted(os.path.relpath(path, root) for path in glob.glob("rtl/*.v"))
    entries, problems = read_exclusions(exclusion_path, root)

    # RTL POINTS
    # Points of one source construct are summed over instances, parameter sets
    # and testbenches, so a construct is hit when any build hit it.
    merged_points = {}
    covers = []
    for key, fields in points:
        name = os.path.relpath(os.path.join(root, fields.get("f", "")), root)
        kind = fields.get("t", "")
        if kind == "user" and name.startswith("dv/bind/"):
            covers.append((name, int(fields.get("l", 0)), fields))
        if name not in rtl_files or kind not in ("line", "branch"):
            continue
        line = int(fields["l"])
        entry = excluded_by(entries, name, line, fields.get("o", ""))
        ident = (name, line, int(fields.get("n", 0)), kind, fields.get("o", ""))
        point = merged_points.setdefault(ident, {"count": 0, "span": set(), "entry": entry})
        point["count"] += fields["count"]
        point["span"] |= span(fields)
    for ident, point in merged_points.items():
        if point["entry"]:
            point["entry"]["points"] += 1
            point["entry"]["hits"] += point["count"] > 0
    for entry in entries:
        if entry["points"] == 0:
            problems.append(f"exclusion {entry['file']}:{entry['first']}: matches no coverage point")
        elif entry["hits"]:
            problems.append(f"exclusion {entry['file']}:{entry['first']}: {entry['hits']} of its "
                            f"{entry['points']} points were hit, so the code is reachable")

    # ANNOTATED SOURCE
    # The tool is given the same summed points, with the exclusions removed.
    rtl_dat = os.path.join(out, "rtl.dat")
    with open(rtl_dat, "w") as dat:
        dat.write("# SystemC::Coverage-3\n")
        for (name, line, column, kind, comment), point in sorted(merged_points.items()):
            if point["entry"]:
                continue
            module = os.path.basename(name)[:-2]
            fields = [("f", name), ("l", line), ("n", column), ("t", kind),
                      ("page", f"v_{kind}/{module}"), ("o", comment)]
            if point["span"]:
                fields.append(("S", ranges(point["span"])))
            fields.append(("h", module))
            key = "".join(f"\x01{field}\x02{value}" for field, value in fields)
            dat.write(f"C '{key}' {point['count']}\n")
    summary = tool("--annotate", os.path.join(out, "annotated"), "--annotate-all",
                   "--annotate-min", "1", "--annotate-points", rtl_dat)
    tool("--write-info", os.path.join(out, "rtl.info"), rtl_dat)

    # PER-FILE FIGURES
    say("PER FILE (rtl/*.v, exclusions applied, target 90 % of lines and of branches)")
    say(f"  {'file':26} {'lines':>15} {'':>7}  {'branches':>13} {'':>7}  excl  verdict")
    total = [0, 0, 0, 0]
    unmeasured = []
    gaps = {}
    sources = {}
    for name in rtl_files:
        sources[name] = open(name).read().splitlines()
        mine = [(ident, point) for ident, point in merged_points.items()
                if ident[0] == name and point["entry"] is None]
        excluded = sum(1 for ident, point in merged_points.items()
                       if ident[0] == name and point["entry"])
        by_line = {}
        for ident, point in mine:
            for line in point["span"]:
                by_line.setdefault(line, []).append(point["count"])
        lines_hit = sum(1 for counts in by_line.values() if min(counts) > 0)
        arms = [(ident, point) for ident, point in mine
                if ident[3] == "branch" or ident[4] in ARMS]
        arms_hit = sum(1 for _, point in arms if point["count"] > 0)
        figures = [lines_hit, len(by_line), arms_hit, len(arms)]
        total = [a + b for a, b in zip(total, figures)]
        if not mine:
            readers = [path for path in glob.glob(os.path.join(out, "obj", "*", "*__ver.d"))
                       if re.search(r"(^|\s)" + re.escape(name) + r"(\s|$)", open(path).read())]
            verdict = f"none (read by {len(readers)} builds)" if readers else "FAIL (never built)"
        elif meets(lines_hit, len(by_line)) and meets(arms_hit, len(arms)):
            verdict = "PASS"
        else:
            verdict = "FAIL"
        if verdict == "PASS":
            passed += 1
        elif verdict.startswith("none"):
            unmeasured.append(name)
        else:
            failed.append(f"{name}: {verdict}")
        say(f"  {name[4:]:26} {lines_hit:>6} / {len(by_line):<6} {percent(lines_hit, len(by_line))}"
            f"  {arms_hit:>5} / {len(arms):<5} {percent(arms_hit, len(arms))}  {excluded:>4}  "
            f"{verdict}")
        gaps[name] = (sorted(line for line, counts in by_line.items() if min(counts) == 0),
                      sorted((ident[1], ident[4]) for ident, point in arms if point["count"] == 0))
    verdict = "PASS" if meets(total[0], total[1]) and meets(total[2], total[3]) else "FAIL"
    say(f"  {'total':26} {total[0]:>6} / {total[1]:<6} {percent(total[0], total[1])}"
        f"  {total[2]:>5} / {total[3]:<5} {percent(total[2], total[3])}        {verdict}")
    if verdict == "PASS":
        passed += 1
    else:
        failed.append("total: FAIL")
    for name in unmeasured:
        say(f"  {name} has no line or branch point outside its exclusions (Verilator places "
            "none on continuous assignments and instances), so it is not counted")
    say()
    say("verilator_coverage on the same RTL points (its own counting):")
    for text in summary.splitlines():
        if re.match(r"^\s+(line|branch)\s+:|^\s+lines with", text):
            say("  " + text.strip())
    say()

    # EXCLUSIONS
    say("EXCLUSIONS")
    for entry in entries:
        lines = f"{entry['first']}" + (f"-{entry['last']}" if entry["last"] != entry["first"] else "")
        arm = f" {entry['arm']} arm" if entry["arm"] else ""
        count = f"{entry['points']} point" + ("s" if entry["points"] != 1 else "")
        say(f"  {entry['file']}:{lines}{arm} ({count}): {entry['reason']}")
    for problem in problems:
        say(f"  FAIL {problem}")
        failed.append(problem)
    if not entries and not problems:
        say("  none")
    say()

    # COVER POINTS
    say("COVER POINTS (cover property in dv/bind)")
    found = {}
    for name, line, fields in covers:
        found[(name, line)] = found.get((name, line), 0) + fields["count"]
    for name in sorted(glob.glob("dv/bind/*.sv")):
        for number, text in enumerate(open(name), 1):
            if re.match(r"^\s*(\w+\s*:\s*)?cover\s+property\b", text):
                found.setdefault((name, number), None)
    for (name, line), count in sorted(found.items()):
        text = open(name).read().splitlines()[line - 1].strip()
        if count is None:
            state = "FAIL no coverage point (checker not bound in any build)"
        elif count == 0:
            state = "FAIL not hit"
        else:
            state = f"hit {count} times"
        say(f"  {name}:{line} {text}")
        say(f"      {state}")
        if count:
            passed += 1
        else:
            failed.append(f"cover point {name}:{line}: {state[5:]}")
    say()

    # UNCOVERED CODE
    say(UNCOVERED)
    for name in rtl_files:
        lines, arms = gaps[name]
        if not lines and not arms:
            continue
        say(f"  {name}")
        for line in lines:
            say(f"    {line:5}  {sources[name][line - 1].strip()}")
        for line, comment in arms:
            say(f"    {line:5}  {comment} arm never taken: {sources[name][line - 1].strip()}")
    say()

    say("FAILED")
    for item in failed:
        say(f"  {item}")
    if not failed:
        say("  none")
    closing = f"{passed} passed, {len(failed)} failed"
    say(closing)

    with open(os.path.join(out, "report.txt"), "w") as text:
        text.write("\n".join(report) + "\n")
    print("\n".join(report[:report.index(UNCOVERED)]))
    print(f"uncovered lines are listed in {out}/report.txt, annotated sources in {out}/annotated")
    print("\n".join(report[report.index("FAILED"):]))
    # Known issues count as failed but, as in the test scripts, do not fail
    # the exit status.
    return 0 if len(failed) == known_failed else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (OSError, RuntimeError, ValueError) as error:
        print(f"coverage report failed: {error}")
        print("0 passed, 1 failed")
        sys.exit(1)
