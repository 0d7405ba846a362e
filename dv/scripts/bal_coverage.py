#!/usr/bin/env python3
# RTL coverage report

import argparse
import fnmatch
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TARGET = 90.0
HEADER = "# SystemC::Coverage-3"
POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER = re.compile(r"^\s*(\w+)\s*:\s*cover\s+property\b")
LABEL = re.compile(r"^\s*(\w+)\s*:\s*$")
report = []


class ReadError(Exception):
    pass


def say(text=""):
    print(text, flush=True)
    report.append(text)


def tool(*command):
    result = subprocess.run(["verilator_coverage", *command], cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        raise ReadError(f"verilator_coverage {command[0]} failed: {result.stderr.strip()[:400]}")
    return result.stdout


def read_table(path, build, width):
    rows = []
    for number, line in enumerate(open(path), 1):
        fields = [] if line.lstrip().startswith("#") else line.split(None, width - 1)
        if fields and (len(fields) < width or fields[0] not in ("all", "large", "small")):
            raise ReadError(f"{path}:{number}: expected a build, a name and a reason")
        if fields and fields[0] in ("all", build):
            rows.append([field.strip() for field in fields[1:]])
    return rows


def read_points(path):
    lines = open(path).read().splitlines()
    if not lines or lines[0] != HEADER:
        raise ReadError(f"{path}: no coverage data header")
    for number, line in enumerate(lines[1:], 2):
        match = POINT.match(line)
        if not match:
            raise ReadError(f"{path}:{number}: line not understood: {line[:120]!r}")
        fields = dict(part.split("\x02", 1) for part in match.group(1).split("\x01")[1:])
        if not {"f", "l", "n", "t", "o"} <= set(fields):
            raise ReadError(f"{path}:{number}: point without its file, line, column, type or name")
        yield fields, int(match.group(2))


def write_point(handle, fields, count):
    key = "".join(f"\x01{name}\x02{value}" for name, value in fields.items())
    handle.write(f"C '{key}' {count}\n")


def main(args):
    data = os.path.abspath(args.data)
    exclusions = read_table(os.path.join(ROOT, "dv", "coverage", "exclusions.txt"), args.build, 3)
    known = [row[1] for row in read_table(os.path.join(ROOT, "dv", "tests", "known_issues.txt"), args.build, 3)
             if row[0] == "coverage"]

    def excluded(name):
        return next((pattern for pattern, _ in exclusions if fnmatch.fnmatch(name, pattern)), None)

    # Read the data file of every test that ran
    expected = os.path.join(data, "expected.txt")
    if not os.path.exists(expected):
        raise ReadError(f"{expected} does not exist, run the tests with COVERAGE=1")
    files = [os.path.join(data, line.strip()) for line in open(expected) if line.strip()]
    missing = [os.path.basename(path) for path in files if not os.path.exists(path)]
    if not files or missing:
        raise ReadError("data files missing: " + (", ".join(missing) or "expected.txt names none"))
    for path in files:
        for _ in read_points(path):
            pass
    say(f"coverage: {len(files)} data files in {data}")
    tool("--write", os.path.join(data, "merged.dat"), *files)

    # Keep the points of the measured RTL files, named from the project root
    # and without their instance, so that the tool merges every instance and
    # bench of a statement into one point. A block of statements is a line
    # point, a side of ?: a branch point, and any other arm of a decision
    # both.
    design = [line.split("#")[0].strip() for line in open(os.path.join(ROOT, "rtl", "bal.f"))]
    measured = [name for name in design if name and not excluded(name)]

    # Find the lines of the functions excluded by name (file:name,name), and
    # the constructs excluded by the text of their line (files@regex)
    functions = {}
    constructs = {pattern: 0 for pattern, _ in exclusions if "@" in pattern}
    sources = {}

    def construct(name, number):
        if name not in sources:
            sources[name] = open(os.path.join(ROOT, name)).read().splitlines()
        for pattern in constructs:
            files, _, regex = pattern.partition("@")
            if fnmatch.fnmatch(name, files) and re.search(regex, sources[name][number - 1]):
                constructs[pattern] += 1
                return True
        return False

    for pattern, _ in exclusions:
        name, _, wanted = pattern.partition(":")
        if name == "cover" or not wanted or "@" in pattern:
            continue
        text = open(os.path.join(ROOT, name)).read().splitlines()
        for function in wanted.split(","):
            start = next((number for number, line in enumerate(text, 1)
                          if re.search(rf"\bfunction\b.*\b{function}\s*\(", line)), None)
            if start is None:
                raise ReadError(f"exclusion {pattern}: {name} has no function {function}")
            end = next(number for number in range(start, len(text) + 1)
                       if re.match(r"\s*endfunction\b", text[number - 1]))
            functions.setdefault(name, set()).update(range(start, end + 1))
    labels = {}
    # Take a cover's label from its own line or, as Verible formats it, the line above
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "check", "*.sv"))):
        previous = ""
        for number, line in enumerate(open(path), 1):
            match = COVER.match(line)
            if not match and re.match(r"^\s*cover\s+property\b", line):
                match = LABEL.match(previous)
                if not match:
                    raise ReadError(f"{path}:{number}: cover property without a label")
            if match:
                labels[f"{os.path.basename(path)[:-3]}.{match.group(1)}"] = 0
            previous = line
    labels = {label: None for label in labels if not excluded(f"cover:{label}")}
    raw = os.path.join(data, "measured_points.dat")
    merged = os.path.join(data, "measured.dat")
    with open(raw, "w") as handle:
        handle.write(HEADER + "\n")
        for fields, count in read_points(os.path.join(data, "merged.dat")):
            name = os.path.relpath(os.path.realpath(os.path.join(ROOT, fields["f"])), ROOT)
            fields.pop("h", None)
            module = os.path.basename(name)[:-3]
            fields.update(f=name, page=f"v_{fields['t']}/{module}")
            if fields["t"] == "user" and name.startswith("rtl/check/"):
                label = f"{module}.{fields['o']}"
                if label in labels:
                    labels[label] = (labels[label] or 0) + count
                    write_point(handle, fields, count)
            elif fields["t"] in ("line", "branch") and name in measured and (
                    int(fields["l"]) in functions.get(name, ()) or construct(name, int(fields["l"]))):
                continue
            elif fields["t"] in ("line", "branch") and name in measured:
                for kind in ("line", "branch"):
                    if fields["o"] != ("cond" if kind == "line" else "block"):
                        write_point(handle, dict(fields, t=kind, page=f"v_{kind}/{module}"), count)
            elif name.startswith("rtl/") and not excluded(name):
                raise ReadError(f"{fields['f']}:{fields['l']}: {fields['t']} point of a file that is "
                                f"neither measured nor excluded")
    for pattern, count in constructs.items():
        if not count:
            raise ReadError(f"exclusion {pattern} matches no point")
    tool("--write", merged, raw)
    tool("--write-info", os.path.join(data, "measured.info"), merged)
    tool("--annotate", os.path.join(data, "annotate"), "--annotate-all", "--annotate-min", "1", merged)
    summary = tool("--report", "summary", merged)
    summary = {kind: f"{hit}/{total}" for kind, hit, total in
               re.findall(r"^\s*(\w+)\s*:\s*[\d.]+%\s*\(\s*(\d+)/\s*(\d+)\)", summary, re.M)}

    # Count each file's points
    figures = {name: [0, 0, 0, 0] for name in measured}
    for fields, count in read_points(merged):
        if fields["t"] != "user":
            slot = 0 if fields["t"] == "line" else 2
            figures[fields["f"]][slot] += count > 0
            figures[fields["f"]][slot + 1] += 1
    totals = [sum(column) for column in zip(*figures.values())]
    for kind, hit, total in (("line", totals[0], totals[1]), ("branch", totals[2], totals[3])):
        if summary.get(kind) != f"{hit}/{total}":
            raise ReadError(f"the tool's {kind} summary {summary.get(kind)} is not the {hit}/{total} counted")

    # Report every file, the totals and every cover point
    failures = []
    unread = [name for name in measured if not figures[name][1]]
    say(f"{'File':<40} {'Line points':>19} {'Branch points':>19}")
    for name, (line_hit, lines, arm_hit, arms) in list(figures.items()) + [("Total", totals)]:
        if not lines:
            say(f"{name:<40} {'no data':>19}  NOT READ")
            continue
        line_rate = 100.0 * line_hit / lines
        arm_rate = 100.0 * arm_hit / arms if arms else 100.0
        low = line_rate < TARGET or arm_rate < TARGET
        say(f"{name:<40} {line_hit:>7}/{lines:<5} {line_rate:5.1f}% {arm_hit:>7}/{arms:<5} {arm_rate:5.1f}%"
            f"{'  below 90%' if low else ''}")
        if low and name == "Total":
            failures.append(f"total below {TARGET:.0f}%: lines {line_rate:.1f}%, branches {arm_rate:.1f}%")
    say("\nExcluded")
    for pattern, reason in exclusions:
        say(f"  {pattern:<38} {reason}")
    say("\nCover points")
    for label, count in sorted(labels.items()):
        say(f"  {label:<60} {'no data' if count is None else count:>9}{'  NOT HIT' if not count else ''}")
        if count is None:
            unread.append(f"cover point {label}")
        elif count == 0:
            failures.append(f"cover point {label} not hit")
    # Report the test plan cover points that the subsystem testbench counts
    say("\nTestbench cover points")
    counts = {name.strip(): 0 for name in open(os.path.join(ROOT, "dv", "coverage", "testbench_covers.txt"))
              if name.strip() and not name.startswith("#")}
    for path in files:
        if os.path.basename(path).startswith("tb_"):
            for line in open(path[:-len(".dat")] + ".cover"):
                name, count = line.rsplit(None, 1)
                if name in counts:
                    counts[name] += int(count)
    for name, count in counts.items():
        say(f"  {name:<60} {count:>9}{'  NOT HIT' if count == 0 else ''}")
        if count == 0:
            failures.append(f"testbench cover point {name} not hit")
    say("\ncoverage: verilator_coverage summary: " + ", ".join(f"{kind} {summary.get(kind)}" for kind in
                                                            ("line", "branch", "user")))
    say(f"coverage: unhit points are marked with % in {os.path.join(data, 'annotate')}")
    if unread:
        raise ReadError("no data for " + ", ".join(unread))

    # Judge the run
    for failure in failures:
        say(f"coverage: {failure}")
    if failures and known:
        say(f"coverage: PASSED with known issues ({known[0]})")
    else:
        say("coverage: FAILED" if failures else "coverage: PASSED")
    return 1 if failures and not known else 0


if __name__ == "__main__":
    parser = argparse.ArgumentParser(description="Merge coverage data and report RTL coverage")
    parser.add_argument("--data", required=True, help="folder with expected.txt and the data files")
    parser.add_argument("--build", required=True, choices=("large", "small"))
    arguments = parser.parse_args()
    try:
        status = main(arguments)
    except (ReadError, OSError, UnicodeDecodeError, ValueError) as error:
        say(f"coverage: cannot read the coverage data: {error}")
        say("coverage: FAILED")
        status = 1

    # Keep a copy of the report beside the data
    if os.path.isdir(arguments.data):
        with open(os.path.join(arguments.data, "report.txt"), "w") as handle:
            handle.write("\n".join(report) + "\n")
    sys.exit(status)
