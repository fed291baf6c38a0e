#!/usr/bin/env python3
"""Merges coverage data of every run and reports line and branch figures of the RTL."""
import argparse
import collections
import os
import re
import sys

TARGET = 90.0


def parse_lines(text):
    lines = set()
    for part in text.split(","):
        if "-" in part:
            low, high = part.split("-")
            lines.update(range(int(low), int(high) + 1))
        elif part:
            lines.add(int(part))
    return lines


def read_file_list(path):
    """RTL files of a Verilator file list, nested lists included."""
    files = set()
    with open(path, encoding="utf-8") as handle:
        for row in handle:
            row = row.split("//")[0].strip()
            if row.startswith("-f "):
                files |= read_file_list(row[3:].strip())
            elif row and not row.startswith(("+", "-")):
                files.add(row)
    return files


def read_points(paths, build_of):
    """Counts of the RTL's points per build, and the cover bins of the top-level benches."""
    points = collections.defaultdict(lambda: collections.defaultdict(int))
    shown = {}
    bins = collections.defaultdict(int)
    for path in paths:
        builds = build_of(path)
        with open(path, encoding="latin-1") as handle:
            for row in handle:
                match = re.match(r"C '(.*)' (\d+)$", row.rstrip("\n"))
                if not match:
                    continue
                fields = {}
                for item in match.group(1).split("\x01"):
                    if "\x02" in item:
                        key, value = item.split("\x02", 1)
                        fields[key] = value
                name = fields.get("f", "")
                kind = fields.get("t", "")
                # Cover points of the testbench: covergroup bins and cover properties
                if name.startswith("dv/tb/") and kind in ("covergroup", "user"):
                    label = fields.get("h", "") if kind == "covergroup" else f"{name}:{fields['l']}"
                    label = label.replace("__vlAnonCG_", "")
                    bins[label] += int(match.group(2))
                    continue
                if not name.startswith("rtl/"):
                    continue
                key = (name, int(fields["l"]), int(fields.get("n", 0)), kind, fields.get("o", ""))
                for build in builds:
                    points[build][key] += int(match.group(2))
                shown[key] = parse_lines(fields.get("S", fields["l"]))
    return points, shown, bins


def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as handle:
        for number, row in enumerate(handle, 1):
            row = row.strip()
            if not row or row.startswith("#"):
                continue
            parts = row.split(None, 2)
            if len(parts) < 3 or ":" not in parts[0] or parts[1] not in ("line", "branch", "all"):
                sys.exit(f"coverage: {path}:{number}: expected 'file:lines kind reason'")
            name, span = parts[0].split(":", 1)
            rules.append({"file": name, "lines": parse_lines(span), "kind": parts[1],
                          "reason": parts[2], "used": 0, "where": f"{path}:{number}"})
    return rules


def excluded(rules, name, line, kind):
    for rule in rules:
        if rule["file"] == name and line in rule["lines"] and rule["kind"] in ("all", kind):
            rule["used"] += 1
            return True
    return False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--builds", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--known", required=True, nargs="+")
    parser.add_argument("--report", required=True)
    parser.add_argument("--runs", required=True, help="runs.txt: name, seed, bench and plusargs of each run")
    parser.add_argument("--build-list", required=True, nargs=2, action="append", metavar=("BUILD", "FILELIST"),
                        help="a build and its RTL file list, the first one also that of the unit benches")
    parser.add_argument("data", nargs="*")
    args = parser.parse_args()
    failed = False

    with open(args.builds, encoding="utf-8") as handle:
        for row in handle:
            if not row.startswith("BUILT "):
                print(f"coverage: {row.strip()}")
                failed = True
    known = set()
    for path in args.known:
        with open(path, encoding="utf-8") as handle:
            known |= {row.split()[0] for row in handle if row.strip() and not row.startswith("#")}
    runs = 0
    with open(args.results, encoding="utf-8") as handle:
        for row in handle:
            verdict, name, seed = row.split()
            runs += 1
            if verdict != "PASS":
                note = "known failure" if name in known else "FAILED"
                print(f"coverage: run {name} {seed}: {verdict} ({note})")
                failed = failed or name not in known
    if not args.data:
        print("coverage: no coverage data")
        return 1

    bench_of = {}
    with open(args.runs, encoding="utf-8") as handle:
        for row in handle:
            name, seed, bench = row.split()[:3]
            bench_of[f"{name}_{seed}.dat"] = bench
    build_names = [name for name, _ in args.build_list]
    files_of = {name: read_file_list(path) for name, path in args.build_list}

    def build_of(path):
        # A unit bench counts for every build that has no bench of its own for that unit
        bench = bench_of.get(os.path.basename(path))
        if bench is None:
            sys.exit(f"coverage: {path} belongs to no run")
        if bench.startswith("top_"):
            return [bench[4:]]
        unit = bench[5:]
        for name in build_names:
            if unit.endswith("_" + name):
                return [name]
        return [name for name in build_names
                if name == build_names[0] or not os.path.exists(f"dv/unit/{unit}/tb_{name}.f")]

    points, shown, bins = read_points(args.data, build_of)
    rules = read_exclusions(args.exclusions)
    figures = {}
    uncovered = {}
    for build in build_names:
        lines = {}
        branches = {}
        for key, count in points[build].items():
            name, line, _, kind, _ = key
            if name not in files_of[build]:
                continue
            if kind == "line":
                for covered_line in shown[key]:
                    if excluded(rules, name, covered_line, "line"):
                        continue
                    lines[(name, covered_line)] = lines.get((name, covered_line), False) or count > 0
            elif kind == "branch":
                if excluded(rules, name, line, "branch"):
                    continue
                branches[key] = branches.get(key, False) or count > 0
        figures[build] = (lines, branches)

    for rule in rules:
        if rule["used"] == 0:
            print(f"coverage: {rule['where']}: exclusion matches no point")
            failed = True

    def share(hit, total):
        return 100.0 * hit / total if total else 100.0

    with open(args.report, "w", encoding="utf-8") as report:
        for build in build_names:
            lines, branches = figures[build]
            per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
            for (name, _), hit in lines.items():
                per_file[name][0] += hit
                per_file[name][1] += 1
            for key, hit in branches.items():
                per_file[key[0]][2] += hit
                per_file[key[0]][3] += 1
            report.write(f"{build + ' build':44} {'lines':>15} {'branches':>15}\n")
            for name in sorted(per_file):
                hit_l, all_l, hit_b, all_b = per_file[name]
                report.write(f"{name:44} {hit_l:5}/{all_l:5} {share(hit_l, all_l):5.1f}% "
                             f"{hit_b:5}/{all_b:5} {share(hit_b, all_b):5.1f}%\n")
            report.write(f"\nnot covered in the {build} build\n")
            for (name, line), hit in sorted(lines.items()):
                if not hit:
                    report.write(f"{name}:{line} line\n")
            for key, hit in sorted(branches.items()):
                if not hit:
                    report.write(f"{key[0]}:{key[1]} branch {key[4]}\n")
            report.write("\n")
        report.write("cover points\n")
        for label, count in sorted(bins.items()):
            report.write(f"{label:60} {count:9}{'' if count else '  NOT HIT'}\n")

    print(f"coverage: {runs} runs, {sum(r['used'] > 0 for r in rules)} exclusions, "
          f"target {TARGET:.0f}% of lines and of branches in each build; see {args.report}")
    for build in build_names:
        lines, branches = figures[build]
        hit_l = sum(lines.values())
        hit_b = sum(branches.values())
        line_share = share(hit_l, len(lines))
        branch_share = share(hit_b, len(branches))
        print(f"coverage: {build}: lines {hit_l}/{len(lines)} {line_share:.1f}%, "
              f"branches {hit_b}/{len(branches)} {branch_share:.1f}%")
        if not lines or not branches:
            print(f"coverage: FAILED: no line or branch of the {build} build in the data")
            failed = True
        elif line_share < TARGET or branch_share < TARGET:
            print(f"coverage: FAILED: {build} build below target")
            failed = True
    missed = sorted(label for label, count in bins.items() if count == 0)
    print(f"coverage: cover points {len(bins) - len(missed)}/{len(bins)} bins hit")
    if not bins:
        print("coverage: FAILED: no cover point found in the data")
        failed = True
    for label in missed:
        print(f"coverage: cover point not hit: {label}")
    if missed:
        failed = True
    if failed:
        return 1
    print("coverage: passed")
    return 0

if __name__ == "__main__":
    sys.exit(main())
