#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table."""
import argparse
import re
import subprocess
import sys
from pathlib import Path

TABLE = Path("dv/mutants/table.tsv")
HEADER = "id\tunit\tfile\tline\tclass\told\tnew\ttest\n"

# Fault operators, tried in this order from a per-row starting point
OPERATORS = [
    (" == ", " != "),
    (" != ", " == "),
    (" && ", " || "),
    (" || ", " && "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + ", " - "),
    (" - ", " + "),
    (" < ", " <= "),
    (" > ", " >= "),
    (" >= ", " > "),
    (" & ", " | "),
    (" | ", " & "),
    ("!", ""),
    ("~", ""),
]

CONTROL = re.compile(r"\b(if|else|case|valid|ready|state|busy|full|empty|grant|req|done|err|credit|count)\b|_valid|_ready|_state")
SKIP = re.compile(r"^\s*(//|input|output|logic|localparam|parameter|typedef|module|endmodule|import|assert|a_\w+\s*:|`|end\b|begin\b|\)|\(|function|endfunction|return)")


def eligible_lines(path):
    lines = path.read_text().splitlines()
    in_assert = False
    out = []
    for number, text in enumerate(lines, 1):
        stripped = text.strip()
        if stripped.startswith("`ifndef SYNTHESIS"):
            in_assert = True
        if in_assert:
            if stripped.startswith("`endif"):
                in_assert = False
            continue
        if not stripped or SKIP.match(stripped) or "assert" in stripped:
            continue
        code = text.split("//")[0]
        if any(old in code for old, _ in OPERATORS):
            out.append((number, text))
    return out


def shuffled(items, seed):
    data = "\n".join(str(i) for i in range(len(items))) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    src = Path("build/mutants/shuf_source")
    src.parent.mkdir(parents=True, exist_ok=True)
    src.write_bytes(source)
    result = subprocess.run(["shuf", f"--random-source={src}"], input=data,
                            capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in result.split()]


def builds(path, number, new_text, flist, top):
    copy = Path("build/mutants/check") / path
    copy.parent.mkdir(parents=True, exist_ok=True)
    lines = path.read_text().splitlines(keepends=True)
    lines[number - 1] = new_text + "\n"
    copy.write_text("".join(lines))
    files = []
    for line in Path(flist).read_text().splitlines():
        line = line.strip()
        if line.startswith("-f "):
            files += [l.strip() for l in Path(line[3:]).read_text().splitlines() if l.strip()]
        elif line:
            files.append(line)
    files = [str(copy) if f == str(path) else f for f in files if not f.startswith("+")]
    result = subprocess.run(["slang", "-q", "--top", top] + files,
                            capture_output=True, text=True)
    return result.returncode == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("test")
    parser.add_argument("--seed", default="tnv")
    args = parser.parse_args()

    files = sorted(Path("rtl", args.unit).glob("*.sv"))
    candidates = {"control": [], "data": []}
    for path in files:
        for number, text in eligible_lines(path):
            kind = "control" if CONTROL.search(text) else "data"
            candidates[kind].append((path, number, text))

    if not TABLE.exists():
        TABLE.write_text(HEADER)
    rows = TABLE.read_text().splitlines()[1:]
    taken = {(r.split("\t")[2], r.split("\t")[3]) for r in rows}
    next_id = max((int(r.split("\t")[0][1:]) for r in rows), default=0) + 1

    want = {"control": (args.count + 1) // 2, "data": args.count // 2}
    added = []
    for kind in ("control", "data"):
        picked = 0
        for index, (path, number, text) in enumerate(shuffled(candidates[kind], args.seed + kind)):
            if picked == want[kind]:
                break
            if (str(path), str(number)) in taken:
                continue
            code = text.split("//")[0]
            start = (next_id + index) % len(OPERATORS)
            for step in range(len(OPERATORS)):
                old, new = OPERATORS[(start + step) % len(OPERATORS)]
                if old in code:
                    new_text = text.replace(old, new, 1)
                    if builds(path, number, new_text, "rtl/tnv_enterprise.f", f"tnv_{args.unit}"):
                        added.append(f"M{next_id:02d}\t{args.unit}\t{path}\t{number}\t{kind}\t"
                                     f"{text.strip()}\t{new_text.strip()}\t{args.test}")
                        next_id += 1
                        picked += 1
                        taken.add((str(path), str(number)))
                        break
        if picked < want[kind]:
            print(f"draw: only {picked} {kind} lines for {args.unit}", file=sys.stderr)

    with TABLE.open("a") as table:
        for row in added:
            table.write(row + "\n")
    print(f"draw: {len(added)} rows added for {args.unit}")


if __name__ == "__main__":
    main()
