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
import threading
import time

TABLE = os.path.join(os.path.dirname(os.path.abspath(__file__)), "mutants.tsv")
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test", "proof", "waiver"]

# Most rows that may be waived
WAIVERS_MAX = 2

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

    # Keep the whole table half in control logic
    control = sum(row["kind"] == "control" for row in rows)
    control_count = min(max((len(rows) + args.count) // 2 - control, 0), args.count)
    for kind, count in (("control", control_count), ("data", args.count - control_count)):
        for place in shuf(sorted(pool[kind]), count + len(taken), args.seed):
            if count == 0:
                break
            path, number = place.rsplit(":", 1)
            if (path, number) in taken:
                continue
            with open(path) as handle:
                old = handle.readlines()[int(number) - 1].rstrip("\n")
            rows.append({"id": str(next_id), "unit": args.unit, "kind": kind, "file": path, "line": number,
                         "old": old.strip(), "new": mutate(old).strip(), "test": args.test, "proof": "",
                         "waiver": ""})
            taken.add((path, number))
            next_id += 1
            count -= 1
    write_table(rows)
    print(f"draw: {args.unit}: table now has {len(rows)} rows")


# Exit status of a unit run script whose testbench did not build
BUILD_FAILED = 3

# Failing verdicts that only the testbench or its checkers print
KILL_EVIDENCE = [
    ("assertion", re.compile(r"%Error: .*Assertion failed")),
    ("testbench $fatal", re.compile(r"%Fatal: .*Assertion failed in .*: (.*)")),
    ("watchdog", re.compile(r"ERROR: global timeout|no result for \d+ cycles|did not complete in time")),
    ("result line", re.compile(r"^RESULT: \d+ passed, [1-9]\d* failed", re.M)),
]
RESULT = re.compile(r"^(?:RESULT: )?\d+ passed, (\d+) failed", re.M)


def judge(status, log):
    """Return the verdict of one test run and the evidence for it."""
    if status == BUILD_FAILED and "BUILD FAILED" in log:
        # Only Verilator's error on a source line shows that the mutant does not build; a
        # failure of the C++ compiler or its cache is the machine's, so the row stays
        source_error = re.search(r"^%Error: \S+\.s?vh?:\d+.*$", log, re.M)
        if source_error:
            return "not building", source_error.group(0).strip()
        return "error", "build failed without a Verilator error on a source line"
    for name, pattern in KILL_EVIDENCE:
        match = pattern.search(log)
        if match:
            return "killed", f"{name}: {match.group(0).strip()}"
    results = RESULT.findall(log)
    if status == 0 and results and all(failed == "0" for failed in results):
        return "survived", "no failure reported"
    return "error", f"exit status {status} with no failing verdict from the testbench"


def locate(row, lines):
    """Find the row's line on its number or, if it moved, as the one line of the file with its text."""
    index = int(row["line"]) - 1
    if index < len(lines) and lines[index].strip() == row["old"]:
        return index
    matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
    return matches[0] if len(matches) == 1 else None


def test_environment(out):
    """Share one compiler cache between the runs when ccache is installed, unless the caller chose one."""
    environment = dict(os.environ)
    if "OBJCACHE" not in environment and shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
    if environment.get("OBJCACHE"):
        environment.setdefault("CCACHE_DIR", os.path.abspath(os.path.join(out, "ccache")))
        environment.setdefault("CCACHE_IGNOREOPTIONS", "-I../*")
    return environment


def run_test(command, work, log_path, timeout, environment=None):
    """Run a test command in its own process group, killing the group on a time-out.

    Return the exit status (None on a time-out), the log and the CPU time (user and system) of the
    command and every process it waited for."""
    if environment is None:
        environment = test_environment(os.path.dirname(work))
    with open(log_path, "w") as log:
        process = subprocess.Popen(["bash", "-c", command], cwd=work, stdout=log, stderr=subprocess.STDOUT,
                                   env=environment, start_new_session=True)
        deadline = time.monotonic() + timeout
        while True:
            pid, wait_status, usage = os.wait4(process.pid, os.WNOHANG)
            if pid:
                break
            if time.monotonic() > deadline:
                os.killpg(process.pid, signal.SIGKILL)
                _, wait_status, usage = os.wait4(process.pid, 0)
                process.returncode = os.waitstatus_to_exitcode(wait_status)
                return None, "", usage.ru_utime + usage.ru_stime
            time.sleep(0.2)
        process.returncode = os.waitstatus_to_exitcode(wait_status)
    with open(log_path) as log:
        return process.returncode, log.read(), usage.ru_utime + usage.ru_stime


def copy_tree(work):
    if os.path.exists(work):
        shutil.rmtree(work)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))


def run_baseline(test, out, timeout):
    """Run a test on the unmutated tree, which must pass for its kills to count."""
    name = "baseline_" + re.sub(r"[^A-Za-z0-9]+", "_", test).strip("_")[-60:]
    work = os.path.join(out, name)
    copy_tree(work)
    start = time.monotonic()
    status, log, cpu = run_test(test, work, work + ".log", timeout)
    shutil.rmtree(work)
    if status is None:
        return "timed out", f"wall-clock limit of {timeout} s", cpu
    verdict, evidence = judge(status, log)
    return verdict, f"{evidence}, {time.monotonic() - start:.0f} s, {cpu:.0f} CPU-s", cpu


def run_one(row, out, timeout, baseline_passes):
    """Apply one mutant to a copy of the tree and run its test once the test has passed unmutated."""
    if not baseline_passes():
        return "not judged", "its test fails unmutated", None, 0.0
    work = os.path.join(out, f"mutant_{row['id']}")
    copy_tree(work)
    line = apply_mutant(row, work, os.path.join(work, row["file"]))
    if line is None:
        shutil.rmtree(work)
        return "gone", "line no longer in the file", None, 0.0
    start = time.monotonic()
    status, log, cpu = run_test(row["test"], work, work + ".log", timeout)
    shutil.rmtree(work)
    if status is None:
        return "timed out", f"wall-clock limit of {timeout} s", line, cpu
    verdict, evidence = judge(status, log)
    evidence = f"{evidence}, {time.monotonic() - start:.0f} s, {cpu:.0f} CPU-s"

    # Prove a survivor equivalent when its row names a proof
    if verdict == "survived" and row.get("proof"):
        proof_verdict, proof_evidence, proof_cpu = run_proof(row, out, timeout)
        cpu += proof_cpu
        if proof_verdict in ("proved", "error"):
            return proof_verdict, f"{proof_evidence}; test: {evidence}", line, cpu
        return "survived", f"{proof_evidence}; test: {evidence}", line, cpu
    return verdict, evidence, line, cpu


def apply_mutant(row, root, target):
    """Write the row's file from root with the fault applied to target, and return its line or None."""
    with open(os.path.join(root, row["file"])) as handle:
        lines = handle.readlines()
    index = locate(row, lines)
    if index is None:
        return None
    lines[index] = lines[index].replace(row["old"], row["new"])
    with open(target, "w") as handle:
        handle.writelines(lines)
    return index + 1


def run_proof(row, out, timeout):
    """Prove the row's mutant equivalent to the unmutated RTL with eqy.

    Each proof file of the row names the project root as @ROOT@ and the mutated file as @MUTANT@.
    Return "proved" only when eqy reports every partition of every file proved."""
    if not shutil.which("eqy"):
        return "error", "eqy is not installed", 0.0
    folder = os.path.abspath(os.path.join(out, f"proof_{row['id']}"))
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    mutant = os.path.join(folder, os.path.basename(row["file"]))
    if apply_mutant(row, ".", mutant) is None:
        return "error", "line no longer in the file", 0.0
    cpu = 0.0
    proofs = []
    for proof in row["proof"].split():
        name = os.path.splitext(os.path.basename(proof))[0]

        # Fill in the root and the mutated file
        with open(proof) as handle:
            config = handle.read()
        config = config.replace("@ROOT@", os.path.abspath(".")).replace("@MUTANT@", mutant)
        with open(os.path.join(folder, name + ".eqy"), "w") as handle:
            handle.write(config)

        # Run eqy and take only its own PASS verdict
        start = time.monotonic()
        status, log, proof_cpu = run_test(f"eqy -f -j 1 -d {name} {name}.eqy", folder,
                                          os.path.join(folder, name + ".log"), timeout,
                                          environment=dict(os.environ))
        cpu += proof_cpu
        elapsed = f"{time.monotonic() - start:.0f} s, {proof_cpu:.0f} CPU-s"
        if status is None:
            return "not proved", f"eqy {proof}: wall-clock limit of {timeout} s", cpu
        passed = os.path.exists(os.path.join(folder, name, "PASS"))
        if not (status == 0 and passed and re.search(r"DONE \(PASS, rc=0\)", log)):
            reason = re.findall(r"^.*(?:Could not prove|Failed|DONE \(|ERROR).*$", log, re.M)
            return "not proved", f"eqy {proof}: {reason[-1].strip() if reason else f'exit status {status}'}, " \
                f"{elapsed}", cpu
        partitions = len(re.findall(r"Proved equivalence of partition", log))
        proofs.append(f"eqy {proof}: {partitions} partitions proved, {elapsed}")
    return "proved", "; ".join(proofs), cpu


def prove_equivalent(args):
    """Run the equivalence proof of one row on its own."""
    row = next((row for row in read_table() if row["id"] == args.id), None)
    if row is None or not row.get("proof"):
        print(f"equiv: row {args.id} has no proof")
        return 1
    print(f"equiv: mutant {row['id']} with {row['proof']}", flush=True)
    verdict, evidence, _ = run_proof(row, args.out, args.timeout)
    print(f"equiv: mutant {row['id']}: {verdict} ({evidence})")
    print(f"{int(verdict == 'proved')} passed, {int(verdict != 'proved')} failed")
    return 0 if verdict == "proved" else 1


def run(args):
    table = read_table()
    rows = [row for row in table if not args.units or row["unit"] in args.units]
    rows.sort(key=lambda row: args.units.index(row["unit"]) if args.units else 0)
    os.makedirs(args.out, exist_ok=True)
    tests = sorted({row["test"] for row in rows}, key=lambda test: -sum(row["test"] == test for row in rows))
    tests = tests if args.baseline else []
    print(f"mutants: {len(rows)} rows, {len(tests)} baseline runs, {args.jobs} jobs, logs in {args.out}", flush=True)
    counts = dict.fromkeys(["killed", "proved", "survived", "waived", "not building", "gone", "timed out",
                            "error", "not judged"], 0)
    baseline = {}
    results = []
    cpu_total = {"baselines": 0.0, "rows": 0.0}
    started = time.monotonic()
    leaving = set()
    moved = {}

    # Run each test unmutated first, since a kill counts only where the test passes, and its
    # mutants after it, so they find the unchanged objects in the compiler cache
    baseline_done = {test: threading.Event() for test in tests}
    baseline_verdict = {}

    def baseline_job(test):
        try:
            verdict, evidence, cpu = run_baseline(test, args.out, args.timeout)
        except Exception as error:
            verdict, evidence, cpu = "error", f"runner failed: {error!r}", 0.0
        baseline_verdict[test] = verdict
        baseline_done[test].set()
        return verdict, evidence, cpu

    def baseline_passes(test):
        if not args.baseline:
            return True
        baseline_done[test].wait()
        return baseline_verdict[test] == "survived"

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(baseline_job, test): test for test in tests}
        futures.update({pool.submit(run_one, row, args.out, args.timeout,
                                    lambda test=row["test"]: baseline_passes(test)): row
                        for row in rows})
        for future in concurrent.futures.as_completed(futures):
            item = futures[future]
            if isinstance(item, str):
                verdict, evidence, cpu = future.result()
                cpu_total["baselines"] += cpu
                baseline[item] = verdict == "survived"
                print(f"baseline: {item}: {'passes' if baseline[item] else verdict} ({evidence})", flush=True)
                continue
            try:
                verdict, evidence, line, cpu = future.result()
            except Exception as error:
                verdict, evidence, line, cpu = "error", f"runner failed: {error!r}", None, 0.0
            cpu_total["rows"] += cpu
            print(f"mutant {item['id']} ({item['unit']}, {item['file']}:{line or item['line']}): {verdict}"
                  f" ({evidence})", flush=True)
            results.append((item, verdict, evidence, line))

    # Judge every row once its test's baseline is known
    print("mutants: verdicts")
    for row, verdict, evidence, line in sorted(results, key=lambda result: int(result[0]["id"])):
        if args.baseline and not baseline[row["test"]] and verdict != "gone":
            verdict, evidence = "not judged", "its test fails unmutated"
        elif verdict == "survived" and row.get("waiver"):
            verdict, evidence = "waived", row["waiver"]
        elif verdict == "killed" and (row.get("waiver") or row.get("proof")):
            evidence += "; its waiver or proof no longer applies"
        counts[verdict] += 1
        if verdict in ("not building", "gone"):
            leaving.add(row["id"])
        elif line is not None and str(line) != row["line"]:
            moved[row["id"]] = str(line)
        print(f"mutant {row['id']} ({row['unit']}, {row['kind']}): {verdict} ({evidence})", flush=True)

    # Drop rows that no longer build or whose line is gone, and follow moved lines
    if leaving or moved:
        for row in table:
            row["line"] = moved.get(row["id"], row["line"])
        write_table([row for row in table if row["id"] not in leaving])
        for number in sorted(leaving, key=int):
            print(f"mutants: row {number} leaves the table")
    print("mutants: " + ", ".join(f"{count} {verdict}" for verdict, count in counts.items()))
    print(f"mutants: {time.monotonic() - started:.0f} s, {sum(cpu_total.values()):.0f} CPU-s"
          f" ({cpu_total['baselines']:.0f} in baselines, {cpu_total['rows']:.0f} in rows)")
    failed = len(rows) - counts["killed"] - counts["proved"] - counts["waived"] - counts["not building"] \
        - counts["gone"]

    # Allow only the stated number of waivers in the whole table
    waivers = [row["id"] for row in table if row.get("waiver")]
    if len(waivers) > WAIVERS_MAX:
        print(f"mutants: {len(waivers)} rows carry a waiver ({', '.join(waivers)}), at most {WAIVERS_MAX} may")
        failed += 1
    print(f"{counts['killed'] + counts['proved'] + counts['waived']} passed, {failed} failed")
    return 0 if failed == 0 else 1


def prove(args):
    """Prove a mutant equivalent with a SymbiYosys harness that names it <module>_mutant."""
    row = next(row for row in read_table() if row["id"] == args.id)
    out = os.path.abspath(os.path.join(args.out, f"prove_{row['id']}"))
    os.makedirs(out, exist_ok=True)

    # Write the mutated file under a new module name
    with open(row["file"]) as handle:
        lines = handle.readlines()
    index = locate(row, lines)
    if index is None:
        print(f"prove: the line of mutant {row['id']} is gone")
        return 1
    lines[index] = lines[index].replace(row["old"], row["new"])
    module = os.path.splitext(os.path.basename(row["file"]))[0]
    mutant = os.path.join(out, f"{module}_mutant.sv")
    with open(mutant, "w") as handle:
        handle.write(re.sub(rf"\bmodule {module}\b", f"module {module}_mutant", "".join(lines)))

    # Prove each harness top by induction
    sources = [os.path.abspath(path) for path in args.sources] + [os.path.abspath(row["file"]), mutant,
                                                                   os.path.abspath(args.harness)]
    failed = 0
    for top in args.tops:
        sby = os.path.join(out, f"{top}.sby")
        with open(sby, "w") as handle:
            handle.write(f"[options]\nmode prove\ndepth {args.depth}\n\n[engines]\nsmtbmc yices\n\n[script]\n"
                         f"read_slang --top {top} {' '.join(os.path.basename(path) for path in sources)}\n"
                         f"prep -top {top}\n\n[files]\n" + "\n".join(sources) + "\n")
        print(f"prove: mutant {row['id']}, {top}", flush=True)
        result = subprocess.run(["sby", "-f", "-d", os.path.join(out, top), sby], capture_output=True, text=True,
                                timeout=args.timeout)
        with open(os.path.join(out, f"{top}.log"), "w") as handle:
            handle.write(result.stdout + result.stderr)
        status = "PASS" if result.returncode == 0 and "DONE (PASS" in result.stdout else "FAIL"
        print(f"prove: {top}: {status} (log {os.path.join(out, top + '.log')})", flush=True)
        failed += status != "PASS"
    print(f"{len(args.tops) - failed} passed, {failed} failed")
    return 0 if failed == 0 else 1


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
    run_parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per test run")
    run_parser.add_argument("--no-baseline", dest="baseline", action="store_false",
                            help="skip the unmutated run of each test")
    run_parser.add_argument("units", nargs="*")
    prove_parser = sub.add_parser("prove")
    prove_parser.add_argument("--id", required=True)
    prove_parser.add_argument("--harness", required=True)
    prove_parser.add_argument("--top", dest="tops", action="append", required=True)
    prove_parser.add_argument("--depth", type=int, default=4)
    prove_parser.add_argument("--timeout", type=int, default=3600)
    prove_parser.add_argument("--out", default="build/mutants")
    prove_parser.add_argument("sources", nargs="*", help="packages and modules the harness needs")
    equiv_parser = sub.add_parser("equiv")
    equiv_parser.add_argument("--id", required=True)
    equiv_parser.add_argument("--timeout", type=int, default=3600)
    equiv_parser.add_argument("--out", default="build/mutants")
    args = parser.parse_args()
    if args.command == "equiv":
        return prove_equivalent(args)
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "prove":
        return prove(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
