import re
import sys

NUMBER = r"(-?[\d.]+)"
LINE = re.compile(
    rf"^timing: (\S+) cells (\d+) flops (\d+) macros (\d+) cell_area_um2 {NUMBER} "
    rf"macro_area_um2 {NUMBER} wc_slack_ps {NUMBER} wc_tns_ps {NUMBER} "
    rf"bc_slack_ps {NUMBER} bc_tns_ps {NUMBER} start (\S+) end (\S+)$"
)

rows = []
failed = False
for path in sys.argv[1:]:
    try:
        with open(path) as handle:
            found = [LINE.match(line.strip()) for line in handle]
    except OSError:
        found = []
    found = [match for match in found if match]
    if len(found) != 1:
        print(f"{path}: no timing line")
        failed = True
        continue
    rows.append(found[0].groups())

print(
    "| unit | cells | flops | macros | cell area (um2) | macro area (um2) "
    "| WC setup slack (ps) | WC TNS (ps) | BC setup slack (ps) | BC TNS (ps) | WC worst path |"
)
print("|---|---:|---:|---:|---:|---:|---:|---:|---:|---:|---|")
for name, cells, flops, macros, cell_area, macro_area, wc, wc_tns, bc, bc_tns, start, end in rows:
    print(
        f"| {name} | {cells} | {flops} | {macros} | {cell_area} | {macro_area} "
        f"| {wc} | {wc_tns} | {bc} | {bc_tns} | {start} to {end} |"
    )
    if float(wc) < 0 or float(bc) < 0:
        failed = True

sys.exit(1 if failed else 0)
