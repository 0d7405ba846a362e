#!/usr/bin/env python3
"""Draw and run one-line RTL mutants."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

TABLE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "waiver"]

# Fixed operator list, tried in order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r" \+ 1'b1", " - 1'b1"),
    (r" \+ ", " - "),
    (r" - ", " + "),
    (r" < ", " <= "),
    (r" > ", " >= "),
    (r" >= ", " > "),
    (r" \^ ", " | "),
    (r" & ", " | "),
    (r" \| ", " & "),
    (r"!(?!=)", ""),
    (r"~", ""),
]

CONTROL = re.compile(r"valid|ready|state|_en\b|enable|count|start|busy|done|abort|last|full|empty|credit|pending")
SKIP = re.compile(r"^\s*(//|for\b|import|module|endmodule|input|output|logic|localparam|parameter|typedef|assert|cover|bind|\)|\(|end|begin|always|assign\s*$)")


def mutate(text):
    """Return the first operator's mutation of a line, or None."""
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            return text[: match.start()] + replacement + text[match.end():]
    return None


def candidates(files):
    pool = {"control": [], "data": []}
    for path in files:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                body = text.rstrip("\n")
                if SKIP.match(body) or not body.strip():
                    continue
                if "<=" not in body and "=" not in body and "?" not in body:
                    continue
                if mutate(body) is None:
                    continue
                kind = "control" if CONTROL.search(body) else "data"
                pool[kind].append(f"{path}:{number}")
    return pool


def shuf(lines, count, seed):
    """Draw count lines with shuf, seeded so the draw can be repeated."""
    if not lines or count <= 0:
        return []
    listing = os.path.join("build", "mutants", "candidates.txt")
    os.makedirs(os.path.dirname(listing), exist_ok=True)
    with open(listing, "w") as handle:
        handle.write("\n".join(lines) + "\n")
    result = subprocess.run(["bash", "-c", f"shuf -n {count} --random-source=<(yes {seed}) {listing}"],
                            capture_output=True, text=True, check=True)
    return result.stdout.split()


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    pool = candidates(args.files)
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    half = args.count // 2
    for kind, count in (("control", args.count - half), ("data", half)):
        for place in shuf(sorted(pool[kind]), count + len(taken), args.seed):
            if count == 0:
                break
            path, number = place.rsplit(":", 1)
            if (path, number) in taken:
                continue
            with open(path) as handle:
                old = handle.readlines()[int(number) - 1].rstrip("\n")
            rows.append({"id": str(next_id), "unit": args.unit, "kind": kind, "file": path, "line": number,
                         "old": old.strip(), "new": mutate(old).strip(), "test": args.test, "waiver": ""})
            taken.add((path, number))
            next_id += 1
            count -= 1
    write_table(rows)
    print(f"draw: {args.unit}: table now has {len(rows)} rows")


def run_one(row, out):
    """Apply one mutant to a copy of the tree and run its test."""
    work = os.path.join(out, f"mutant_{row['id']}")
    if os.path.exists(work):
        shutil.rmtree(work)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
    target = os.path.join(work, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # Follow a line that moved; a line that is gone leaves the table
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            shutil.rmtree(work)
            return row, "gone"
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(target, "w") as handle:
        handle.writelines(lines)
    outcome = subprocess.run(["bash", "-c", row["test"]], cwd=work, capture_output=True, text=True)
    with open(work + ".log", "w") as handle:
        handle.write(outcome.stdout + outcome.stderr)
    shutil.rmtree(work)
    return row, "killed" if outcome.returncode != 0 else "survived"


def run(args):
    rows = [row for row in read_table() if not args.units or row["unit"] in args.units]
    os.makedirs(args.out, exist_ok=True)
    counts = {"killed": 0, "survived": 0, "gone": 0, "waived": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, verdict in pool.map(lambda row: run_one(row, args.out), rows):
            if verdict == "survived" and row.get("waiver"):
                verdict = "waived"
            counts[verdict] += 1
            note = f" ({row['waiver']})" if verdict == "waived" else ""
            print(f"mutant {row['id']} ({row['unit']}, {row['file']}:{row['line']}): {verdict}{note}", flush=True)
    print(f"mutants: {counts['gone']} with their line gone, {counts['waived']} survivors waived")
    print(f"{counts['killed']} passed, {counts['survived']} failed")
    return 0 if counts["survived"] == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--unit", required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--seed", default="ballater")
    draw_parser.add_argument("--test", required=True)
    draw_parser.add_argument("files", nargs="+")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--out", default="build/mutants")
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("units", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
