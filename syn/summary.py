import re
import sys

LINE = re.compile(
    r"^timing: (\S+) cells (\d+) flops (\d+) macros (\d+) worst_slack_ps (-?[\d.]+) "
    r"tns_ps (-?[\d.]+) start (\S+) end (\S+)$"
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

print("| unit | cells | flops | macros | worst setup slack (ps) | TNS (ps) | worst path |")
print("|---|---:|---:|---:|---:|---:|---|")
for name, cells, flops, macros, slack, tns, start, end in rows:
    print(f"| {name} | {cells} | {flops} | {macros} | {slack} | {tns} | {start} to {end} |")
    if float(slack) < 0:
        failed = True

sys.exit(1 if failed else 0)
