#!/usr/bin/env python3
"""Line, branch and cover-point figures from a merged Verilator coverage file."""
import argparse
import fnmatch
import re
import sys
from collections import defaultdict
from pathlib import Path

# Files of each unit, for the per-unit table
UNITS = {
    "rename": ["nh_rename*.sv"],
    "freelist": ["nh_freelist*.sv"],
    "rob": ["nh_rob*.sv"],
    "sched": ["nh_sched*.sv", "nh_age_matrix.sv"],
    "replay": ["nh_replay.sv"],
    "lq": ["nh_lq*.sv"],
    "sq": ["nh_sq.sv"],
    "sb": ["nh_sb.sv"],
    "recover": ["nh_recover.sv"],
    "reconfig": ["nh_reconfig.sv"],
    "regs": ["nh_regs.sv"],
    "mdp": ["nh_mdp*.sv"],
    "top": ["nh_smt.sv", "nh_ram_1r1w.sv", "nh_pkg.sv"],
}


def unit_of(path):
    name = Path(path).name
    for unit, patterns in UNITS.items():
        if any(fnmatch.fnmatch(name, pattern) for pattern in patterns):
            return unit
    return "other"


def read_points(path):
    points = []
    for raw in Path(path).read_text().splitlines():
        match = re.match(r"^C '(.*)' (\d+)$", raw)
        if not match:
            if raw.startswith("#") or not raw.strip():
                continue
            sys.exit(f"coverage: unparsed line in {path}: {raw[:80]}")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def source_lines(spec):
    lines = set()
    for part in filter(None, spec.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path, root):
    """Tab-separated: file glob, first-line regex, last-line regex or -, reason."""
    rules = []
    for number, raw in enumerate(Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) != 4 or not fields[3].strip():
            sys.exit(f"coverage: {path}:{number} needs file, start, end and a reason")
        glob, start, end, reason = fields
        ranges = defaultdict(set)
        for source in sorted(root.glob(glob)):
            text = source.read_text().splitlines()
            line = 0
            while line < len(text):
                if re.search(start, text[line]):
                    last = line
                    if end != "-":
                        while last < len(text) and not re.search(end, text[last]):
                            last += 1
                    ranges[str(source.relative_to(root))].update(range(line + 1, last + 2))
                    line = last
                line += 1
        if not ranges:
            sys.exit(f"coverage: exclusion {path}:{number} matches no line")
        rules.append({"where": f"{path}:{number}", "reason": reason, "lines": ranges, "used": 0})
    return rules


def excluded(rules, source, line):
    for rule in rules:
        if line in rule["lines"].get(source, ()):
            rule["used"] += 1
            return True
    return False


def cover_labels(path):
    labels = {}
    module = None
    for raw in Path(path).read_text().splitlines():
        found = re.match(r"^module (\w+)", raw)
        if found:
            module = found.group(1)
        found = re.match(r"^\s*(c_\w+)\s*:\s*cover property", raw)
        if found:
            labels.setdefault(module, []).append(found.group(1))
    return labels


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("--root", default=".")
    parser.add_argument("--rtl-list", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--covers", required=True)
    parser.add_argument("--missed", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    args = parser.parse_args()
    root = Path(args.root).resolve()

    labels = cover_labels(args.covers)
    rtl = [line.strip() for line in Path(args.rtl_list).read_text().split() if line.strip()]
    rules = read_exclusions(args.exclusions, root)
    points = read_points(args.merged)

    # Merge instances: a line or branch is hit when any instance hit it
    line_hits = defaultdict(int)
    branch_hits = defaultdict(int)
    cover_hits = defaultdict(int)
    kinds = set()
    for point in points:
        source = point.get("f", "")
        kind = point.get("t", "")
        if point.get("page", "").startswith("v_user/nh_cover_"):
            # Parameter variants of a module get a suffix, such as __Re0
            module = point["page"].split("/", 1)[1]
            module = next((name for name in labels
                           if module == name or module.startswith(name + "__")), module)
            scope = point["h"].split(".u_cover.", 1)[-1]
            cover_hits[(module, scope)] += point["count"]
            continue
        if source not in rtl:
            continue
        kinds.add(kind)
        if kind == "line":
            for line in source_lines(point.get("S", point["l"])):
                line_hits[(source, line)] += point["count"]
        elif kind == "branch":
            key = (source, int(point["l"]), point.get("n", ""), point.get("o", ""))
            branch_hits[key] += point["count"]
        else:
            sys.exit(f"coverage: unexpected point type '{kind}' in {source}")

    # Verilator puts no line points on continuous assignments or package
    # functions, so only files with procedural blocks must show up
    procedural = [source for source in rtl
                  if re.search(r"^\s*always", (root / source).read_text(), re.M)]
    missing = [source for source in procedural
               if not any(key[0] == source for key in line_hits)]
    if missing:
        sys.exit("coverage: no line data for " + " ".join(missing))

    lines = {key: count for key, count in line_hits.items() if not excluded(rules, *key)}
    branches = {key: count for key, count in branch_hits.items()
                if not excluded(rules, key[0], key[1])}

    per_unit = defaultdict(lambda: [0, 0, 0, 0])
    for (source, _), count in lines.items():
        per_unit[unit_of(source)][0] += 1
        per_unit[unit_of(source)][1] += count > 0
    for (source, *_), count in branches.items():
        per_unit[unit_of(source)][2] += 1
        per_unit[unit_of(source)][3] += count > 0

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':10} {'lines':>14} {'':>7} {'branches':>14} {'':>7}")
    for unit in sorted(per_unit):
        total_l, hit_l, total_b, hit_b = per_unit[unit]
        print(f"{unit:10} {hit_l:6}/{total_l:<7} {percent(hit_l, total_l):6.1f}% "
              f"{hit_b:6}/{total_b:<7} {percent(hit_b, total_b):6.1f}%")
    line_total = len(lines)
    line_hit = sum(count > 0 for count in lines.values())
    branch_total = len(branches)
    branch_hit = sum(count > 0 for count in branches.values())
    line_pct = percent(line_hit, line_total)
    branch_pct = percent(branch_hit, branch_total)
    print(f"LINES    {line_hit}/{line_total} {line_pct:.1f}% (target {args.target:.0f}%)")
    print(f"BRANCHES {branch_hit}/{branch_total} {branch_pct:.1f}% (target {args.target:.0f}%)")
    for rule in rules:
        print(f"excluded {rule['used']} points ({rule['where']}): {rule['reason']}")

    with open(args.missed, "w") as out:
        for source, line in sorted(key for key, count in lines.items() if count == 0):
            out.write(f"line {source}:{line}\n")
        for source, line, column, comment in sorted(
                key for key, count in branches.items() if count == 0):
            out.write(f"branch {source}:{line}:{column} {comment}\n")

    # Cover points: every label of the cover-point file must appear and be hit
    status = 0
    hit_names = defaultdict(int)
    for (module, scope), count in cover_hits.items():
        print(f"cover {module}.{scope} {count}")
        hit_names[(module, scope.split(".")[-1])] += count
    for module, names in labels.items():
        for label in names:
            if (module, label) not in hit_names:
                print(f"COVER MISSING {module}.{label} (no data)")
                status = 1
    misses = [f"{module}.{scope}" for (module, scope), count in cover_hits.items() if count == 0]
    for name in sorted(misses):
        print(f"COVER MISS {name}")
    covered = len(cover_hits) - len(misses)
    print(f"COVER POINTS {covered}/{len(cover_hits)} hit")

    if misses:
        status = 1
    if line_pct < args.target or branch_pct < args.target:
        status = 1
    print("coverage: " + ("PASS" if status == 0 else "FAIL"))
    return status


if __name__ == "__main__":
    sys.exit(main())
