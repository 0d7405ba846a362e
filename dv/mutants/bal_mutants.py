#!/usr/bin/env python3
"""Draw and run one-line RTL mutants."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import time

TABLE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "proof", "waiver"]
WAIVERS_MAX = 2

# Fixed operator list, tried in order on a drawn line
OPERATORS = [(r"==", "!="), (r"!=", "=="), (r"&&", "||"), (r"\|\|", "&&"), (r"1'b1", "1'b0"), (r"1'b0", "1'b1"),
             (r" \+ 1'b1", " - 1'b1"), (r" \+ ", " - "), (r" - ", " + "), (r" < ", " <= "), (r" > ", " >= "),
             (r" >= ", " > "), (r" \^ ", " | "), (r" & ", " | "), (r" \| ", " & "), (r"!(?!=)", ""), (r"~", "")]
CONTROL = re.compile(r"valid|ready|state|_en\b|enable|count|start|busy|done|abort|last|full|empty|credit|pending")
SKIP = re.compile(r"^\s*(//|for\b|import|module|endmodule|input|output|logic|localparam|parameter|typedef|assert|"
                  r"cover|bind|\)|\(|end|begin|always|assign\s*$)")

# A row's test in this form is the test step's own command, whose result the row can reuse
STEP_TEST = re.compile(r"make test BUILD=(small|large) SEED=(\d+) TEST=(\w+)")

# Evidence of a kill, printed only by a testbench or its checkers
KILL_EVIDENCE = [
    ("assertion", re.compile(r"%Error: .*Assertion failed.*")),
    ("testbench $fatal", re.compile(r"%Fatal: .*Assertion failed in .*")),
    ("watchdog", re.compile(r"ERROR: global timeout|no result for \d+ cycles")),
    ("result line", re.compile(r"^(RESULT: )?\d+ passed, [1-9]\d* failed", re.M)),
]
PASSED = re.compile(r"^(?:RESULT: )?\d+ passed, 0 failed", re.M)

# Settings of the calling make that must not reach a row's own make. A row always runs plain and
# writes into its own copy's build folder, where the runner reads its log
CALLER_SETTINGS = ("MAKEFLAGS", "MFLAGS", "MAKEOVERRIDES", "MAKELEVEL", "COVERAGE", "COVERAGE_DIR", "OUT")


def mutate(text):
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        if match:
            return text[:match.start()] + replacement + text[match.end():]
    return None


def read_table():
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

    # List the lines the operators can change, by kind
    pool = {"control": [], "data": []}
    for path in args.files:
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                body = text.rstrip("\n")
                if not body.strip() or SKIP.match(body) or not re.search(r"=|\?", body) or mutate(body) is None:
                    continue
                pool["control" if CONTROL.search(body) else "data"].append(f"{path}:{number}")

    # Draw with shuf, keeping the whole table half in control logic
    control = min(max((len(rows) + args.count) // 2 - sum(row["kind"] == "control" for row in rows), 0),
                  args.count)
    listing = os.path.join("build", "mutants", "candidates.txt")
    os.makedirs(os.path.dirname(listing), exist_ok=True)
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for kind, count in (("control", control), ("data", args.count - control)):
        if count == 0 or not pool[kind]:
            continue
        with open(listing, "w") as handle:
            handle.write("\n".join(sorted(pool[kind])) + "\n")
        drawn = subprocess.run(["bash", "-c", f"shuf -n {count + len(taken)} --random-source=<(yes {args.seed}) "
                                f"{listing}"], capture_output=True, text=True, check=True).stdout.split()
        for place in [place for place in drawn if tuple(place.rsplit(":", 1)) not in taken][:count]:
            path, number = place.rsplit(":", 1)
            with open(path) as handle:
                old = handle.readlines()[int(number) - 1].rstrip("\n")
            rows.append({"id": str(next_id), "unit": args.unit, "kind": kind, "file": path, "line": number,
                         "old": old.strip(), "new": mutate(old).strip(), "test": args.test, "proof": "",
                         "waiver": ""})
            next_id += 1
    write_table(rows)
    print(f"draw: {args.unit}: table now has {len(rows)} rows")


def apply_mutant(row, root, target):
    """Write the row's file from root with its fault to target and return the line, or None if it is gone.

    A line whose number moved is found again as the one line of the file with the old text."""
    with open(os.path.join(root, row["file"])) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return None
        index = matches[0]
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(target, "w") as handle:
        handle.writelines(lines)
    return index + 1


def execute(command, folder, log_path, timeout, env=None):
    """Run a command in its own process group and return its status (None on a time-out) and CPU time."""
    with open(log_path, "w") as log:
        process = subprocess.Popen(["bash", "-c", command], cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                   start_new_session=True, env=env)
        deadline = time.monotonic() + timeout
        while True:
            pid, status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                return os.waitstatus_to_exitcode(status), usage.ru_utime + usage.ru_stime
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                _, status, usage = os.wait4(process.pid, 0)
                return None, usage.ru_utime + usage.ru_stime
            time.sleep(0.5)


def test_log(test, results, runner_log):
    """Return the test step's log for a make test command, else the command's own log."""
    match = STEP_TEST.search(test)
    path = os.path.join(results, match[1], match[3] + ".log") if match else runner_log
    if not os.path.exists(path):
        return ""
    with open(path, errors="replace") as handle:
        return handle.read()


def judge(status, log):
    if status is None:
        return "error", "wall-clock limit reached"
    if "BUILD FAILED" in log:
        # Only Verilator's error on a source line shows that the mutant does not build. A failed C++
        # compile or cache is the machine's, so the row stays
        source_error = re.search(r"^%Error: \S+\.s?vh?:\d+.*$", log, re.M)
        if source_error:
            return "gone", f"does not build: {source_error[0].strip()}"
        return "error", "build failed without a Verilator error on a source line"
    for name, pattern in KILL_EVIDENCE:
        match = pattern.search(log)
        if match:
            return "killed", f"{name}: {match[0].strip()[:160]}"
    if status == 0 and PASSED.search(log):
        return "survived", "no failure reported"
    return "error", f"exit status {status} with no verdict from the testbench"


def run_test(name, test, out, timeout, row=None):
    """Run a test on a copy of the tree, with the row's fault when one is given, and prove a surviving
    row equivalent when it names proofs. Return the verdict, evidence, line and CPU times."""
    work = os.path.abspath(os.path.join(out, name))
    shutil.rmtree(work, ignore_errors=True)
    for stale in (".ccache", ".log", ".test.log"):
        if os.path.exists(work + stale):
            os.remove(work + stale)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
    line = None
    if row:
        line = apply_mutant(row, ".", os.path.join(work, row["file"]))
        if line is None:
            shutil.rmtree(work)
            return "gone", "line no longer in the file", None, 0.0, 0.0

    # Build with one job, because each row is one of the runner's jobs and a parallel build of
    # the core bench converts its hierarchical blocks twice
    start = time.monotonic()
    env = {key: value for key, value in os.environ.items() if key not in CALLER_SETTINGS}
    status, cpu = execute(f"JOBS=1 CCACHE_STATSLOG={work}.ccache {test}", work, work + ".log", timeout, env)
    log = test_log(test, os.path.join(work, "build", "test"), work + ".log")
    with open(work + ".test.log", "w") as handle:
        handle.write(log)
    verdict, evidence = judge(status, log)
    evidence += f", {time.monotonic() - start:.0f} s, {cpu:.0f} CPU-s{cache_hits(work + '.ccache')}"
    shutil.rmtree(work)
    proof_cpu = 0.0
    if row and verdict == "survived" and row["proof"]:
        verdict, proof_evidence, proof_cpu = prove(row, out, timeout, row["proof"].split())
        evidence = f"{proof_evidence}; test: {evidence}"
    return verdict, evidence, line, cpu, proof_cpu


def cache_hits(stats_log):
    """Count the compiler cache's hits and misses in one run's statistics log."""
    if not os.path.exists(stats_log):
        return ""
    with open(stats_log) as handle:
        counters = handle.read().split()
    hits = counters.count("direct_cache_hit") + counters.count("preprocessed_cache_hit")
    return f", compiler cache {hits} hits, {counters.count('cache_miss')} misses"


def step_result(test, results):
    """Return the test step's passing result for exactly this command on this tree, or why there is none."""
    match = STEP_TEST.fullmatch(test)
    if not match:
        return None, "the command differs from the test step's"
    build, seed, name = match.groups()
    result = os.path.join(results, build, name + ".result")
    if not os.path.exists(result):
        return None, f"no {result}"

    # The result must be newer than every source the tests read
    sources = ["Makefile"] + [os.path.join(folder, file) for top in ("rtl", "dv", "include")
                              for folder, _, files in os.walk(top) if not folder.startswith("dv/mutants")
                              for file in files]
    newest = max(sources, key=os.path.getmtime)
    if os.path.getmtime(result) <= os.path.getmtime(newest):
        return None, f"{result} is older than {newest}"
    with open(result) as handle:
        verdict = handle.read().strip()
    if not verdict.startswith(f"PASS {name} "):
        return None, f"{result} says {verdict}"
    if not re.search(rf"(?i)\bseed[ =]{seed}\b", test_log(test, results, "")):
        return None, f"the log of {result} names no seed {seed}"
    return verdict, ""


def prove(row, out, timeout, proofs):
    """Prove the row's mutant equivalent with each eqy file, which names the root @ROOT@ and the mutated
    file @MUTANT@. Only eqy's own PASS counts."""
    if not shutil.which("eqy"):
        return "error", "eqy is not installed", 0.0
    folder = os.path.abspath(os.path.join(out, f"proof_{row['id']}"))
    shutil.rmtree(folder, ignore_errors=True)
    os.makedirs(folder)
    mutant = os.path.join(folder, os.path.basename(row["file"]))
    if apply_mutant(row, ".", mutant) is None:
        return "error", "line no longer in the file", 0.0
    cpu, done = 0.0, []
    for proof in proofs:
        name = os.path.splitext(os.path.basename(proof))[0]
        with open(proof) as handle:
            config = handle.read().replace("@ROOT@", os.path.abspath(".")).replace("@MUTANT@", mutant)
        with open(os.path.join(folder, name + ".eqy"), "w") as handle:
            handle.write(config)
        log_path = os.path.join(folder, name + ".log")
        status, proof_cpu = execute(f"eqy -f -j 1 -d {name} {name}.eqy", folder, log_path, timeout)
        cpu += proof_cpu
        with open(log_path, errors="replace") as handle:
            log = handle.read()
        if not (status == 0 and os.path.exists(os.path.join(folder, name, "PASS")) and "DONE (PASS, rc=0)" in log):
            reason = re.findall(r"^.*(?:Could not prove|Failed|DONE \(|ERROR).*$", log, re.M)
            return "survived", f"eqy {proof} not proved: {reason[-1].strip() if reason else status}", cpu
        partitions = len(re.findall(r"Proved equivalence of partition", log))
        done.append(f"eqy {proof}: {partitions} partitions proved, {proof_cpu:.0f} CPU-s")
    return "proved", "; ".join(done), cpu


def run(args):
    table = read_table()
    rows = sorted((row for row in table if row["unit"] in args.units), key=lambda row: args.units.index(row["unit"]))
    os.makedirs(args.out, exist_ok=True)
    started = time.monotonic()
    cpu = {"baselines": 0.0, "rows": 0.0, "proofs": 0.0}

    # Take each test's unmutated verdict from the test step, or run the test unmutated
    baselines = {}
    for test in dict.fromkeys(row["test"] for row in rows):
        baselines[test], reason = step_result(test, args.results)
        print(f"baseline: {test}: " + (f"test step {baselines[test]}" if baselines[test] else
                                       f"runs unmutated, because {reason}"), flush=True)
    runs = [(f"baseline_{index}", test, None) for index, test in enumerate(baselines) if not baselines[test]]
    runs += [(f"mutant_{row['id']}", row["test"], row) for row in rows]
    print(f"mutants: {len(rows)} rows, {len(runs) - len(rows)} unmutated runs, {args.jobs} jobs", flush=True)

    # Start one run per bench, and the bench's other runs once it has filled the compiler cache
    def bench(test):
        name = re.search(r"TEST=(\w+)", test)[1]
        return "core" if name.startswith("core") else name

    queues = {}
    for name, test, row in runs:
        queues.setdefault(bench(test), []).append((name, test, row))
    launched, filled = set(), set()
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {}
        while queues or futures:
            ready = []
            for key in list(queues):
                if key in filled:
                    ready += queues.pop(key)
                elif key not in launched:
                    launched.add(key)
                    ready.append(queues[key].pop(0))
                    if not queues[key]:
                        del queues[key]
            for name, test, row in ready:
                futures[pool.submit(run_test, name, test, args.out, args.timeout, row)] = (name, test, row)
            done, _ = concurrent.futures.wait(futures, return_when=concurrent.futures.FIRST_COMPLETED)
            future = done.pop()
            name, test, row = futures.pop(future)
            filled.add(bench(test))
            try:
                verdict, evidence, line, run_cpu, proof_cpu = future.result()
            except Exception as error:
                verdict, evidence, line, run_cpu, proof_cpu = "error", f"runner failed: {error!r}", None, 0.0, 0.0
            if row is None:
                cpu["baselines"] += run_cpu
                baselines[test] = f"unmutated run {verdict}" if verdict == "survived" else None
                print(f"baseline: {test}: {'passes' if verdict == 'survived' else verdict} ({evidence})", flush=True)
                continue
            cpu["rows"] += run_cpu
            cpu["proofs"] += proof_cpu
            print(f"mutant {row['id']}: {verdict} ({evidence})", flush=True)
            results[row["id"]] = (verdict, evidence, line)

    # Judge every row against its baseline and waiver
    counts = dict.fromkeys(["killed", "proved", "waived", "survived", "gone", "error"], 0)
    print("mutants: verdicts")
    for row in rows:
        verdict, evidence, line = results[row["id"]]
        if verdict != "gone" and not baselines[row["test"]]:
            verdict, evidence = "error", "its test does not pass unmutated"
        elif verdict == "survived" and row["waiver"]:
            verdict, evidence = "waived", row["waiver"]
        counts[verdict] += 1
        print(f"mutant {row['id']} ({row['unit']}, {row['kind']}, {row['file']}:{line or row['line']}): {verdict}"
              f" ({evidence})", flush=True)

    # Drop the rows that are gone and keep the lines that moved
    gone = {row["id"] for row in rows if results[row["id"]][0] == "gone"}
    moved = {row["id"]: str(results[row["id"]][2]) for row in rows
             if results[row["id"]][2] and str(results[row["id"]][2]) != row["line"]}
    if gone or moved:
        for row in table:
            row["line"] = moved.get(row["id"], row["line"])
        write_table([row for row in table if row["id"] not in gone])
    for number in sorted(gone, key=int):
        print(f"mutants: row {number} leaves the table")

    waivers = [row["id"] for row in table if row["waiver"]]
    failed = counts["survived"] + counts["error"] + (len(waivers) > WAIVERS_MAX)
    if len(waivers) > WAIVERS_MAX:
        print(f"mutants: rows {', '.join(waivers)} carry waivers, at most {WAIVERS_MAX} may")
    print("mutants: " + ", ".join(f"{count} {verdict}" for verdict, count in counts.items()))
    print(f"mutants: {time.monotonic() - started:.0f} s, {sum(cpu.values()):.0f} CPU-s ("
          + ", ".join(f"{value:.0f} in {name}" for name, value in cpu.items()) + ")")
    print(f"{counts['killed'] + counts['proved'] + counts['waived']} passed, {failed} failed")
    return int(failed != 0)


def prove_sby(args):
    """Prove a mutant equivalent with a SymbiYosys harness that names it <module>_mutant."""
    row = next(row for row in read_table() if row["id"] == args.id)
    out = os.path.abspath(os.path.join(args.out, f"prove_{row['id']}"))
    os.makedirs(out, exist_ok=True)
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    mutant = os.path.join(out, f"{module}_mutant.sv")
    if apply_mutant(row, ".", mutant) is None:
        print(f"prove: the line of mutant {row['id']} is gone")
        return 1
    with open(mutant) as handle:
        text = re.sub(rf"\bmodule {module}\b", f"module {module}_mutant", handle.read())
    with open(mutant, "w") as handle:
        handle.write(text)
    sources = [os.path.abspath(path) for path in args.sources + [row["file"]]] + [mutant,
                                                                                 os.path.abspath(args.harness)]
    failed = 0
    for top in args.tops:
        sby = os.path.join(out, f"{top}.sby")
        with open(sby, "w") as handle:
            handle.write(f"[options]\nmode prove\ndepth {args.depth}\n\n[engines]\nsmtbmc yices\n\n[script]\n"
                         f"read_slang --top {top} {' '.join(os.path.basename(path) for path in sources)}\n"
                         f"prep -top {top}\n\n[files]\n" + "\n".join(sources) + "\n")
        print(f"prove: mutant {row['id']}, {top}", flush=True)
        status, _ = execute(f"sby -f -d {top} {sby}", out, os.path.join(out, f"{top}.log"), args.timeout)
        passed = status == 0 and os.path.exists(os.path.join(out, top, "PASS"))
        print(f"prove: {top}: {'PASS' if passed else 'FAIL'} (log {os.path.join(out, top + '.log')})", flush=True)
        failed += not passed
    print(f"{len(args.tops) - failed} passed, {failed} failed")
    return int(failed != 0)


def equiv(args):
    row = next((row for row in read_table() if row["id"] == args.id and row["proof"]), None)
    if row is None:
        print(f"equiv: row {args.id} names no proof")
        return 1
    verdict, evidence, _ = prove(row, args.out, args.timeout, row["proof"].split())
    print(f"equiv: mutant {row['id']}: {verdict} ({evidence})")
    print(f"{int(verdict == 'proved')} passed, {int(verdict != 'proved')} failed")
    return int(verdict != "proved")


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
    run_parser.add_argument("--jobs", type=int, default=2)
    run_parser.add_argument("--results", default="build/test", help="results of the test step")
    run_parser.add_argument("units", nargs="+")
    equiv_parser = sub.add_parser("equiv")
    equiv_parser.add_argument("--id", required=True)
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("--id", required=True)
    prove_parser.add_argument("--harness", required=True)
    prove_parser.add_argument("--top", dest="tops", action="append", required=True)
    prove_parser.add_argument("--depth", type=int, default=4)
    prove_parser.add_argument("sources", nargs="*", help="packages and modules the harness needs")
    for each in (run_parser, equiv_parser, prove_parser):
        each.add_argument("--out", default="build/mutants")
        each.add_argument("--timeout", type=int, default=3600, help="wall-clock seconds per run")
    args = parser.parse_args()
    return {"draw": draw, "run": run, "equiv": equiv, "prove": prove_sby}[args.command](args) or 0


if __name__ == "__main__":
    sys.exit(main())
