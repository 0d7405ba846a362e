#!/usr/bin/env python3
"""Planted faults of the re-read protocol model."""

import argparse
import concurrent.futures
import os
import re
import subprocess
import sys
import time

MODEL = os.path.join(os.path.dirname(os.path.abspath(__file__)), "bal_reread.m")

# Each fault has a name, the text of the model, its replacement and the error the checker must report
FAULTS = [
    ("stale answer keeps its buffer",
     "      if !responses[r].failed then\n        release_buffer(responses[r].buffer);\n      endif;\n    endif;\n",
     "    endif;\n",
     'invariant "every buffer released once" failed'),
    ("timeout never ends the job",
     "  ==>\n  begin\n    decide(entries[e].job, UNCORRECTABLE);\n  end;\n",
     "  ==>\n  begin\n    reserved[e][entries[e].gen] := true;\n    entries[e].outstanding := false;\n  end;\n",
     'liveness property "every job ends" violated'),
    ("late answer keeps its id reserved",
     "        reserved[e][id.gen] := false;\n",
     "",
     'liveness property "every job ends" violated'),
    ("reset without the idle wait",
     "  phase = HALTED & !offer.valid & forall j: job_id_t do jobs[j].state != LOADING endforall\n",
     "  phase = HALTED\n",
     "reset w"),
    ("reset keeps reserved ids",
     "    for g: gen_t do\n      reserved[e][g] := false;\n      lost[e][g] := false;\n    endfor;\n  endfor;\n"
     "  for t: tag_t do firmware_open[t] := 0; endfor;\n  epoch :=",
     "    for g: gen_t do\n      lost[e][g] := false;\n    endfor;\n  endfor;\n"
     "  for t: tag_t do firmware_open[t] := 0; endfor;\n  epoch :=",
     'liveness property "every job ends" violated'),
    ("issue ignores HALT",
     "    & phase = RUNNING\n  ==>\n  begin\n    entries[e].held := true;\n",
     "  ==>\n  begin\n    entries[e].held := true;\n",
     "reset withdraws a re-read request offer"),
    ("DMA read ignores HALT",
     "    jobs[j].state = READY & phase = RUNNING\n",
     "    jobs[j].state = READY\n",
     "reset with a DMA read outstanding"),
    ("reset reuses an epoch in flight",
     "  phase = IDLE_SEEN & !epoch_in_flight((epoch + 1) % EPOCHS)\n",
     "  phase = IDLE_SEEN\n",
     "decode reads a buffer that is not its own page"),
    ("reset keeps handed-over buffers",
     "    if buffer_state[b] = HELD then\n      buffer_state[b] := POOL;\n      undefine buffer_page[b];\n"
     "    endif;\n",
     "",
     'invariant "every buffer released once" failed'),
    ("response epoch not checked",
     "    if id.epoch = epoch & entries[e].held",
     "    if entries[e].held",
     "decode reads a buffer that is not its own page"),
    ("response generation not checked",
     "entries[e].held & entries[e].gen = id.gen & entries[e].outstanding then",
     "entries[e].held & entries[e].outstanding then",
     "decode reads a buffer that is not its own page"),
    ("issue ignores a reserved generation",
     "    jobs[j].state = QUEUED & !entries[e].held & !reserved[e][next_gen(e)] & !offer.valid\n",
     "    jobs[j].state = QUEUED & !entries[e].held & !offer.valid\n",
     "decode reads a buffer that is not its own page"),
    ("ended ladder keeps no reserved id",
     "    if entries[e].outstanding then\n      reserved[e][entries[e].gen] := true;\n    endif;\n",
     "",
     "decode reads a buffer that is not its own page"),
    ("abort hits decided jobs",
     "      elsif (jobs[j].state = QUEUED | jobs[j].state = WAITING | jobs[j].state = READY) & jobs[j].tag = t then\n",
     "      elsif jobs[j].state != FREE & jobs[j].tag = t then\n",
     "terminal status set twice"),
    ("terminal status keeps the buffer",
     "    if entries[e].has_buffer then\n      release_buffer(entries[e].buffer);\n    endif;\n",
     "",
     'invariant "every buffer released once" failed'),
]


def run(command, log):
    with open(log, "a") as handle:
        return subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT).returncode


def check(index, fault, model, out, threads):
    """Check one faulty copy and return whether the checker reported the expected error."""
    name, old, new, expected = fault
    stem = os.path.join(out, f"fault_{index:02d}")
    if model.count(old) != 1:
        return False, f"its text occurs {model.count(old)} times in the model", 0.0
    with open(stem + ".m", "w") as handle:
        handle.write(model.replace(old, new))
    log = stem + ".log"
    open(log, "w").close()
    start = time.monotonic()
    if run(["rumur", "--deadlock-detection=off", "--threads", str(threads), "--output", stem + ".c", stem + ".m"],
           log) or run(["cc", "-O2", "-mcx16", "-o", stem, stem + ".c", "-lpthread"], log):
        return False, f"the copy does not build, see {log}", time.monotonic() - start
    run([stem], log)
    with open(log, errors="replace") as handle:
        text = handle.read()
    took = time.monotonic() - start
    error = (re.search(r"error trace for the error:\s*\n\s*(.*)", text)
             or re.search(r"^\s*(liveness property .* violated)", text, re.M))
    if not error or not re.search(r"^\s*[1-9]\d* error\(s\) found", text, re.M):
        return False, f"no error found, see {log}", took
    if expected and expected not in error[1]:
        return False, f"another error: {error[1].strip()}", took
    return True, error[1].strip(), took


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/protocol/faults")
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--threads", type=int, default=1, help="checker threads of each copy")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    with open(MODEL) as handle:
        model = handle.read()

    # Check every faulty copy, expecting each to fail
    passed = failed = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(check, index, fault, model, args.out, args.threads)
                   for index, fault in enumerate(FAULTS, 1)]
        for index, (fault, future) in enumerate(zip(FAULTS, futures), 1):
            caught, evidence, took = future.result()
            print(f"{'PASS' if caught else 'FAIL'} fault {index} ({fault[0]}): {evidence} ({took:.0f} s)",
                  flush=True)
            passed += caught
            failed += not caught
    print(f"{passed} passed, {failed} failed")
    return int(failed != 0)


if __name__ == "__main__":
    sys.exit(main())
