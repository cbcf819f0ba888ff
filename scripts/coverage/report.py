#!/usr/bin/env python3
import argparse
import collections
import fnmatch
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0
MEASURES = ("lines", "branches", "toggle", "expr")

parser = argparse.ArgumentParser()
parser.add_argument("--data", required=True)
parser.add_argument("--results", required=True)
parser.add_argument("--known", required=True)
parser.add_argument("--exclusions", required=True)
parser.add_argument("--out", required=True)
parser.add_argument("--skip", nargs="*", default=[])
parser.add_argument("--expect", nargs="*", default=[])
args = parser.parse_args()

errors = []

# every run of a verilated test must have left counts
runs = sorted(os.path.basename(log)[:-4] for log in glob.glob(os.path.join(args.results, "*.log")))
files = sorted(glob.glob(os.path.join(args.data, "*.dat")))
for run in runs:
    if run not in args.skip and not glob.glob(os.path.join(args.data, run + "-*.dat")):
        errors.append(f"{run}: no coverage file")
if not files:
    errors.append("no coverage files at all")
    print("\n".join("error: " + e for e in errors))
    sys.exit(1)

# exclusions: measure, file, line or *, match, reason
exclusions = []
with open(args.exclusions) as stream:
    for number, text in enumerate(stream, 1):
        text = text.rstrip("\n")
        if not text or text.startswith("#") or text.startswith("measure\t"):
            continue
        fields = text.split("\t")
        if len(fields) != 5 or fields[0] not in MEASURES + ("region",) or not fields[4].strip():
            errors.append(f"{args.exclusions}:{number}: needs measure, file, line, match and a reason")
            continue
        exclusions.append({"measure": fields[0], "file": fields[1], "line": fields[2], "match": fields[3],
                           "reason": fields[4], "points": 0})

# every region switched off in the RTL is listed, and every listed region is there
marked = set()
for path in sorted(glob.glob("rtl/**/*.v", recursive=True)):
    with open(path) as stream:
        for number, text in enumerate(stream, 1):
            if re.search(r"verilator\s+coverage_off", text):
                marked.add((path, str(number)))
listed = {(e["file"], e["line"]) for e in exclusions if e["measure"] == "region"}
for path, number in sorted(marked - listed):
    errors.append(f"{path}:{number}: coverage_off without a row in {args.exclusions}")
for path, number in sorted(listed - marked):
    errors.append(f"{args.exclusions}: region {path}:{number} has no coverage_off in the RTL")
for entry in exclusions:
    if entry["measure"] == "region":
        entry["points"] = 1

merged = os.path.join(args.out, "merged.dat")
annotated = os.path.join(args.out, "annotated")
subprocess.run(["verilator_coverage", "--write", merged] + files, check=True, stdout=subprocess.DEVNULL)
subprocess.run(["verilator_coverage", "--annotate", annotated, "--annotate-all", "--annotate-points",
                "--annotate-min", "1", merged], check=True, stdout=subprocess.DEVNULL)

# points merged over instances, parameters and builds, keyed by file, line, column and comment
points = {}
record = re.compile(r"^C '(.*)' (\d+)$")
with open(merged) as stream:
    for number, text in enumerate(stream, 1):
        text = text.rstrip("\n")
        if not text or text.startswith("#"):
            continue
        match = record.match(text)
        if not match:
            errors.append(f"{merged}:{number}: cannot parse: {text[:80]}")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if not {"f", "l", "t", "page"} <= fields.keys():
            errors.append(f"{merged}:{number}: point without file, line or type")
            continue
        # the page names the module with its parameters, so it is left out of the key of code points
        page = fields["page"] if fields["t"] == "user" else ""
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""), page)
        entry = points.setdefault(key, {"count": 0, "lines": set()})
        entry["count"] += int(match.group(2))
        for part in fields.get("S", fields["l"]).split(","):
            first, _, last = part.partition("-")
            entry["lines"].update(range(int(first), int(last or first) + 1))


def excluded(measure, path, line, match):
    for entry in exclusions:
        if entry["measure"] == measure and entry["file"] == path and entry["line"] in ("*", str(line)) \
                and fnmatch.fnmatchcase(match, entry["match"]):
            entry["points"] += 1
            return True
    return False


# a source line is covered when every point attached to it was hit, as verilator_coverage counts it
line_hits = collections.defaultdict(lambda: True)
figures = {measure: collections.defaultdict(lambda: [0, 0]) for measure in MEASURES}
toggle_bits = collections.defaultdict(lambda: True)
cover_points = {}
misses_by_unit = collections.defaultdict(list)
for (path, line, _, kind, comment, page), entry in points.items():
    if kind == "user":
        # a parameterized checker carries its parameters after "__" in the page name
        name = page.split("/", 1)[-1].split("__")[0] + "." + comment
        cover_points[name] = cover_points.get(name, 0) + entry["count"]
    if not path.startswith("rtl/") or path.startswith("rtl/common/asap7/"):
        continue
    unit = path.split("/")[1]
    hit = entry["count"] > 0
    if kind in ("line", "branch"):
        # case items and the arms of an else-if chain are typed as lines, so arms are taken by comment
        arm = kind == "branch" or comment in ("if", "else", "elsif", "case")
        if arm and excluded("branches", path, line, comment):
            continue
        if excluded("lines", path, line, comment):
            continue
        for source_line in entry["lines"]:
            line_hits[(unit, path, source_line)] &= hit
        if arm:
            figures["branches"][unit][0] += hit
            figures["branches"][unit][1] += 1
            if not hit:
                misses_by_unit[unit].append(f"branch {path}:{line} {comment}")
    elif kind == "toggle":
        # a bit counts as toggled when it rose and fell, the two points of its name
        signal, _, _ = comment.rpartition(":")
        if excluded("toggle", path, line, signal):
            continue
        toggle_bits[(unit, path, signal)] &= hit
    elif kind == "expr":
        if excluded("expr", path, line, comment):
            continue
        figures["expr"][unit][0] += hit
        figures["expr"][unit][1] += 1
        if not hit:
            misses_by_unit[unit].append(f"expr {path}:{line} {comment}")

for (unit, path, source_line), hit in line_hits.items():
    figures["lines"][unit][0] += hit
    figures["lines"][unit][1] += 1
    if not hit:
        misses_by_unit[unit].append(f"line {path}:{source_line}")
for (unit, path, signal), hit in toggle_bits.items():
    figures["toggle"][unit][0] += hit
    figures["toggle"][unit][1] += 1
    if not hit:
        misses_by_unit[unit].append(f"toggle {path} {signal}")


def percent(figure):
    return 100.0 * figure[0] / figure[1] if figure[1] else 0.0


known = {}
with open(args.known) as stream:
    for text in stream:
        words = text.split(None, 1)
        if words and not words[0].startswith("#"):
            known[words[0]] = words[1].strip() if len(words) > 1 else ""

misses = []
units = sorted(set().union(*(figures[measure].keys() for measure in MEASURES)))
totals = {measure: [sum(f[0] for f in figures[measure].values()), sum(f[1] for f in figures[measure].values())]
          for measure in MEASURES}
report = [f"{'unit':<10}" + "".join(f" {measure:>15} {'%':>6}" for measure in MEASURES)]
for unit in units + ["overall"]:
    row = f"{unit:<10}"
    for measure in MEASURES:
        figure = totals[measure] if unit == "overall" else figures[measure][unit]
        # a unit without points of a measure has nothing to miss
        shown = f"{percent(figure):6.1f}" if figure[1] else f"{'-':>6}"
        row += f" {figure[0]:>7}/{figure[1]:<7} {shown}"
        misses.append((f"coverage-{unit}-{measure}", figure[1] > 0 and percent(figure) < TARGET))
    report.append(row)

# every exclusion with what it took out, and a row that takes out nothing fails so the table stays true
report.append("")
report.append("exclusions")
for entry in exclusions:
    report.append(f"{entry['measure']:<8} {entry['file']}:{entry['line']} {entry['match']} "
                  f"({entry['points']} points): {entry['reason']}")
    if entry["points"] == 0:
        errors.append(f"exclusion {entry['measure']} {entry['file']}:{entry['line']} {entry['match']} matches nothing")

# a cover point of the plan that no build compiled is reported as not hit
report.append("")
report.append(f"{'cover point':<48} {'count':>10}")
for name in sorted(set(cover_points) | set(args.expect)):
    count = cover_points.get(name)
    report.append(f"{name:<48} {'absent' if count is None else count:>10}")
    misses.append((f"coverage-{name}", not count))

# a listed miss that is met fails too, so the list stays true
failures = []
for name, missed in misses:
    if missed and name in known:
        report.append(f"KNOWN MISS {name}: {known[name]}")
    elif missed:
        failures.append(f"MISSED {name}")
    elif name in known:
        failures.append(f"UNEXPECTED PASS {name}: listed as a known failure")
for name in known:
    if name.startswith("coverage-") and name not in dict(misses):
        failures.append(f"UNKNOWN {name}: listed as a known failure, but not reported")

report += failures + ["error: " + e for e in errors]
with open(os.path.join(args.out, "report.txt"), "w") as stream:
    stream.write("\n".join(report) + "\n")
with open(os.path.join(args.out, "uncovered.txt"), "w") as stream:
    for unit in sorted(misses_by_unit):
        stream.write("".join(f"{unit} {item}\n" for item in sorted(misses_by_unit[unit])))
print("\n".join(report))
print(f"coverage: {len(misses) - len(failures)} met or known, {len(failures) + len(errors)} failed")
sys.exit(1 if failures or errors else 0)
