#!/usr/bin/env python3
# RTL coverage report

import argparse
import fnmatch
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TARGET = 90.0
BUILDS = ("large", "small")

# Verilator 5.052 names the arms of a decision this way in its line points
ARM_COMMENTS = {"if", "else", "elsif", "case"}
POINT_LINE = re.compile(r"^C '(.*)' (\d+)$")
COVER_LABEL = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b")
COVER_BARE = re.compile(r"^\s*cover\s+property\b")


class ReadError(Exception):
    pass


class Tee:
    def __init__(self, *streams):
        self.streams = streams

    def write(self, text):
        for stream in self.streams:
            stream.write(text)

    def flush(self):
        for stream in self.streams:
            stream.flush()


def log(text):
    print(f"coverage: {text}", flush=True)


def read_exclusions(path, build):
    exclusions = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split(None, 2)
            if len(fields) < 3 or fields[0] not in BUILDS + ("all",):
                raise ReadError(f"{path}:{number}: expected a build, a pattern and a reason")
            if fields[0] in ("all", build):
                exclusions.append((fields[1], fields[2]))
    return exclusions


def known_reason(path, build, name):
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        for line in handle:
            fields = line.split(None, 2)
            if len(fields) >= 2 and not fields[0].startswith("#") and fields[:2] == [build, name]:
                return fields[2].strip() if len(fields) > 2 else ""
    return None


def parse_key(key, where):
    fields = {}
    for part in key.split("\x01")[1:]:
        if "\x02" not in part:
            raise ReadError(f"{where}: field without a value in {key!r}")
        name, value = part.split("\x02", 1)
        fields[name] = value
    for name in ("f", "l", "n", "t", "o", "h"):
        if name not in fields:
            raise ReadError(f"{where}: point without field {name}: {key!r}")
    return fields


def read_points(path):
    points = []
    with open(path, errors="strict") as handle:
        lines = handle.read().splitlines()
    if not lines or not lines[0].startswith("# SystemC::Coverage-"):
        raise ReadError(f"{path}: no coverage data header")
    for number, line in enumerate(lines[1:], 2):
        match = POINT_LINE.match(line)
        if not match:
            raise ReadError(f"{path}:{number}: line not understood: {line[:120]!r}")
        fields = parse_key(match.group(1), f"{path}:{number}")
        fields["count"] = int(match.group(2))
        points.append(fields)
    return points


def line_set(spec, where):
    lines = set()
    for part in spec.split(","):
        if not re.fullmatch(r"\d+(-\d+)?", part):
            raise ReadError(f"{where}: line range not understood: {spec!r}")
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def project_path(name):
    path = os.path.realpath(name if os.path.isabs(name) else os.path.join(ROOT, name))
    relative = os.path.relpath(path, ROOT)
    return None if relative.startswith("..") else relative


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def expected_covers(exclusions):
    covers = {}
    for name in sorted(os.listdir(os.path.join(ROOT, "rtl", "check"))):
        if not name.endswith(".sv"):
            continue
        path = os.path.join("rtl", "check", name)
        with open(os.path.join(ROOT, path)) as handle:
            for number, line in enumerate(handle, 1):
                if COVER_BARE.match(line):
                    raise ReadError(f"{path}:{number}: cover property without a label")
                match = COVER_LABEL.match(line)
                if match:
                    label = f"{name[:-3]}.{match.group(1)}"
                    if label in covers:
                        raise ReadError(f"{path}:{number}: cover point {label} named twice")
                    covers[label] = path
    for pattern, _ in exclusions:
        if pattern.startswith("cover:"):
            for label in fnmatch.filter(list(covers), pattern[len("cover:"):]):
                del covers[label]
    return covers


def main():
    parser = argparse.ArgumentParser(description="Merge coverage data and report RTL coverage")
    parser.add_argument("--data", required=True, help="folder with expected.txt and the data files")
    parser.add_argument("--build", required=True, choices=BUILDS)
    parser.add_argument("--exclusions", default=os.path.join(ROOT, "dv", "coverage", "exclusions.txt"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "tests", "known_issues.txt"))
    args = parser.parse_args()
    data = os.path.abspath(args.data)

    # Copy the report to report.txt beside the data
    os.makedirs(data, exist_ok=True)
    report = open(os.path.join(data, "report.txt"), "w")
    sys.stdout = Tee(sys.__stdout__, report)

    try:
        # Read the exclusions and the design files of the build
        exclusions = read_exclusions(args.exclusions, args.build)
        with open(os.path.join(ROOT, "rtl", "bal.f")) as handle:
            design = [line.split("#")[0].strip() for line in handle]
        design = [name for name in design if name]

        def excluded(path):
            for pattern, reason in exclusions:
                if not pattern.startswith("cover:") and fnmatch.fnmatch(path, pattern):
                    return pattern, reason
            return None

        measured = [name for name in design if not excluded(name)]

        # Find every data file the tests had to write
        expected_path = os.path.join(data, "expected.txt")
        if not os.path.exists(expected_path):
            raise ReadError(f"{expected_path} does not exist, run the tests with COVERAGE=1")
        with open(expected_path) as handle:
            files = [os.path.join(data, line.strip()) for line in handle if line.strip()]
        if not files:
            raise ReadError(f"{expected_path} names no data file")
        missing = [path for path in files if not os.path.exists(path)]
        if missing:
            raise ReadError("data files missing: " + ", ".join(os.path.basename(p) for p in missing))
        log(f"{len(files)} data files in {data}")
        for path in files:
            read_points(path)

        # Merge with verilator_coverage and read the merged file back
        merged = os.path.join(data, "merged.dat")
        for command in (["verilator_coverage", "--write", merged] + files,
                        ["verilator_coverage", "--write-info", os.path.join(data, "merged.info"), merged],
                        ["verilator_coverage", "--annotate", os.path.join(data, "annotate"), "--annotate-all",
                         "--annotate-min", "1", merged]):
            result = subprocess.run(command, capture_output=True, text=True)
            if result.returncode != 0:
                raise ReadError(f"{command[0]} {command[1]} failed: {result.stderr.strip()[:400]}")
        log(f"merged into {merged}, annotated sources in {os.path.join(data, 'annotate')}")
        points = read_points(merged)

        # Sort the points into design, excluded and other files
        lines = {name: {} for name in measured}
        arms = {name: {} for name in measured}
        covers = {}
        skipped = {}
        for point in points:
            path = project_path(point["f"])
            where = f"{merged}: {point['f']}:{point['l']}"
            if point["t"] == "user":
                if path is not None and path.startswith("rtl/"):
                    label = f"{os.path.basename(path)[:-3]}.{point['o']}"
                    covers[label] = covers.get(label, 0) + point["count"]
                continue
            if point["t"] not in ("line", "branch"):
                raise ReadError(f"{where}: point type {point['t']} not expected")
            if path is None or not path.startswith("rtl/"):
                continue
            if path not in lines:
                rule = excluded(path)
                if rule is None:
                    raise ReadError(f"{where}: {path} is neither in rtl/bal.f nor excluded")
                skipped[rule[0]] = skipped.get(rule[0], 0) + 1
                continue
            for number in line_set(point.get("S", point["l"]), where) | {int(point["l"])}:
                lines[path][number] = lines[path].get(number, 0) + point["count"]
            if point["t"] == "branch" or point["o"] in ARM_COMMENTS:
                arm = (point["l"], point["n"], point["t"], point["o"])
                arms[path][arm] = arms[path].get(arm, 0) + point["count"]
    except (ReadError, OSError, UnicodeDecodeError, ValueError) as error:
        log(f"cannot read the coverage data: {error}")
        print("coverage: FAILED")
        return 1

    failures = []
    unread = [name for name in measured if not lines[name]]

    # Report each design file and the totals
    print(f"{'File':<40} {'Lines':>17} {'Branches':>17}")
    totals = [0, 0, 0, 0]
    for name in measured:
        if not lines[name]:
            print(f"{name:<40} {'no data':>17} {'no data':>17}  NOT READ")
            continue
        line_hit = sum(1 for count in lines[name].values() if count)
        arm_hit = sum(1 for count in arms[name].values() if count)
        figures = (line_hit, len(lines[name]), arm_hit, len(arms[name]))
        totals = [total + figure for total, figure in zip(totals, figures)]
        low = percent(line_hit, len(lines[name])) < TARGET or percent(arm_hit, len(arms[name])) < TARGET
        print(f"{name:<40} {line_hit:>6}/{len(lines[name]):<5} {percent(line_hit, len(lines[name])):5.1f}%"
              f" {arm_hit:>6}/{len(arms[name]):<5} {percent(arm_hit, len(arms[name])):5.1f}%"
              f"{'  below 90%' if low else ''}")
        if low:
            failures.append(f"{name} below {TARGET:.0f}%")
    line_total = percent(totals[0], totals[1])
    arm_total = percent(totals[2], totals[3])
    print(f"{'Total':<40} {totals[0]:>6}/{totals[1]:<5} {line_total:5.1f}% {totals[2]:>6}/{totals[3]:<5} {arm_total:5.1f}%")
    if line_total < TARGET:
        failures.append(f"total line coverage {line_total:.1f}% below {TARGET:.0f}%")
    if arm_total < TARGET:
        failures.append(f"total branch coverage {arm_total:.1f}% below {TARGET:.0f}%")

    # Report the exclusions
    print("\nExcluded")
    for pattern, reason in exclusions:
        count = skipped.get(pattern, 0)
        print(f"  {pattern:<38} {count:>6} points  {reason}")

    # Report every cover point with its hit count
    try:
        wanted = expected_covers(exclusions)
    except (ReadError, OSError) as error:
        log(f"cannot read the cover points: {error}")
        print("coverage: FAILED")
        return 1
    print("\nCover points")
    for label in sorted(set(wanted) | set(covers)):
        if label not in covers:
            print(f"  {label:<60} {'no data':>9}  NOT READ")
            unread.append(f"cover point {label}")
            continue
        note = "  NOT HIT" if covers[label] == 0 else ""
        print(f"  {label:<60} {covers[label]:>9}{note}")
        if covers[label] == 0:
            failures.append(f"cover point {label} not hit")

    # Judge the run
    print()
    if unread:
        log("no data for " + ", ".join(unread))
        print("coverage: FAILED")
        return 1
    reason = known_reason(args.known, args.build, "coverage")
    log(f"lines {line_total:.1f}%, branches {arm_total:.1f}%, "
        f"{sum(1 for label in wanted if covers.get(label))} of {len(wanted)} cover points hit")
    if failures:
        for failure in failures:
            log(failure)
        if reason is not None:
            log(f"{len(failures)} shortfalls, known issue: {reason}")
            print("coverage: PASSED with known issues")
            return 0
        print("coverage: FAILED")
        return 1
    if reason is not None:
        log(f"listed as a known issue but met ({reason})")
    print("coverage: PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
