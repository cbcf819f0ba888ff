#!/usr/bin/env python3
import argparse
import collections
import glob
import os
import re
import subprocess
import sys

TARGET = 90.0

parser = argparse.ArgumentParser()
parser.add_argument("--data", required=True)
parser.add_argument("--results", required=True)
parser.add_argument("--known", required=True)
parser.add_argument("--out", required=True)
parser.add_argument("--expect", nargs="*", default=[])
args = parser.parse_args()

errors = []

# every run of a verilated test must have left counts
runs = sorted(os.path.basename(log)[:-4] for log in glob.glob(os.path.join(args.results, "*.log")))
files = sorted(glob.glob(os.path.join(args.data, "*.dat")))
for run in runs:
    if not glob.glob(os.path.join(args.data, run + "-*.dat")):
        errors.append(f"{run}: no coverage file")
if not files:
    errors.append("no coverage files at all")
    print("\n".join("error: " + e for e in errors))
    sys.exit(1)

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

# a source line is covered when every point attached to it was hit, as verilator_coverage counts it
line_hits = collections.defaultdict(lambda: True)
branches = collections.defaultdict(lambda: [0, 0])
cover_points = {}
for (path, _, _, kind, comment, page), entry in points.items():
    if kind == "user":
        # a parameterized checker carries its parameters after "__" in the page name
        name = page.split("/", 1)[-1].split("__")[0] + "." + comment
        cover_points[name] = cover_points.get(name, 0) + entry["count"]
    if not path.startswith("rtl/") or path.startswith("rtl/common/asap7/") or kind not in ("line", "branch"):
        continue
    unit = path.split("/")[1]
    for line in entry["lines"]:
        line_hits[(unit, path, line)] &= entry["count"] > 0
    # case items and the arms of an else-if chain are typed as lines, so arms are taken by comment
    if kind == "branch" or comment in ("if", "else", "elsif", "case"):
        branches[unit][0] += entry["count"] > 0
        branches[unit][1] += 1

lines = collections.defaultdict(lambda: [0, 0])
for (unit, _, _), hit in line_hits.items():
    lines[unit][0] += hit
    lines[unit][1] += 1


def percent(figure):
    return 100.0 * figure[0] / figure[1] if figure[1] else 0.0


known = {}
with open(args.known) as stream:
    for text in stream:
        words = text.split(None, 1)
        if words and not words[0].startswith("#"):
            known[words[0]] = words[1].strip() if len(words) > 1 else ""

misses = []
report = [f"{'unit':<12} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}"]
total_lines = [sum(lines[u][0] for u in lines), sum(lines[u][1] for u in lines)]
total_branches = [sum(branches[u][0] for u in branches), sum(branches[u][1] for u in branches)]
for unit, line_figure, branch_figure in [(u, lines[u], branches[u]) for u in sorted(lines)] + \
        [("overall", total_lines, total_branches)]:
    report.append(f"{unit:<12} {line_figure[0]:>6}/{line_figure[1]:<6} {percent(line_figure):6.1f} "
                  f"{branch_figure[0]:>6}/{branch_figure[1]:<6} {percent(branch_figure):6.1f}")
    for kind, figure in (("lines", line_figure), ("branches", branch_figure)):
        misses.append((f"coverage-{unit}-{kind}", percent(figure) < TARGET))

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
print("\n".join(report))
print(f"coverage: {len(misses) - len(failures)} met or known, {len(failures) + len(errors)} failed")
sys.exit(1 if failures or errors else 0)
