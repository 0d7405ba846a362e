#!/usr/bin/env python3
"""Run the layout flows of several units at once within a memory budget."""

import argparse
import os
import re
import shlex
import subprocess
import sys
import time


def peak_estimate(config):
    """Return the peak memory in GB that a unit's configuration declares."""
    for line in open(config):
        match = re.match(r"\s*BAL_PEAK_GB\s*[:?]?=\s*([0-9.]+)\s*$", line)
        if match:
            return float(match.group(1))
    raise ValueError(f"{config} declares no BAL_PEAK_GB")


def tree_rss_kb(root_pid):
    """Return the resident memory of a process and all its descendants."""
    children = {}
    rss = {}
    for entry in os.listdir("/proc"):
        if not entry.isdigit():
            continue
        try:
            with open(f"/proc/{entry}/stat") as handle:
                fields = handle.read().rsplit(")", 1)[1].split()
            with open(f"/proc/{entry}/statm") as handle:
                pages = int(handle.read().split()[1])
        except (OSError, IndexError, ValueError):
            continue
        pid = int(entry)
        children.setdefault(int(fields[1]), []).append(pid)
        rss[pid] = pages * os.sysconf("SC_PAGE_SIZE") // 1024
    total = 0
    stack = [root_pid]
    while stack:
        pid = stack.pop()
        total += rss.get(pid, 0)
        stack.extend(children.get(pid, []))
    return total


def run_name(unit, build):
    """Return the flow's name of a unit's run.

    A block of a hierarchical run (parent/block) is named as the flow's
    Makefile looks for it, after its parent's run.
    """
    parent, _, block = unit.rpartition("/")
    return f"{parent}_{build}_{block}" if parent else f"{unit}_{build}"


def unit_command(unit, args):
    """Return the shell command that lays out one unit and reports it.

    A block also writes its abstract for the parent. The command fails when
    the flow or the abstract fails, so the parent is not started.
    """
    config = f"{args.syn}/{unit}/config.mk"
    name = run_name(unit, args.build)
    log = f"{args.work}/{name}.log"
    usage = f"{args.work}/{name}.time"
    flow = f"{args.flow} DESIGN_CONFIG={shlex.quote(config)}"
    report = f"{flow} run RUN_SCRIPT={shlex.quote(args.syn)}/pnr_report.tcl RUN_LOG_NAME_STEM=bal_pnr_report"
    abstract = ""
    if "/" in unit:
        abstract = (
            f"echo 'pnr: {unit} writing its abstract'; "
            f"{flow} generate_abstract >> {log} 2>&1 || {{ echo 'pnr: {unit} abstract failed'; exit 1; }}; "
        )
    return (
        f"rm -f {usage}; "
        f"if ! /usr/bin/time -f 'wall_s=%e peak_kb=%M' -o {usage} {flow} > {log} 2>&1; then "
        f"echo 'pnr: {unit} flow failed'; exit 1; fi; "
        f"echo 'pnr: {unit} routed, reading timing at WC and BC'; "
        f"{report} >> {log} 2>&1 || echo 'pnr: {unit} report failed'; "
        f"{abstract}"
    )


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", required=True)
    parser.add_argument("--syn", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--flow", required=True)
    parser.add_argument("--memory-gb", type=float, required=True)
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    # Start the largest units first, so the small ones fill in at the end
    try:
        estimates = {unit: peak_estimate(f"{args.syn}/{unit}/config.mk") for unit in args.units}
    except (OSError, ValueError) as error:
        print(f"pnr: {error}")
        return 1
    waiting = sorted(args.units, key=lambda unit: -estimates[unit])
    blocks = {unit: [block for block in args.units if block.startswith(f"{unit}/")] for unit in args.units}
    running = {}
    failed = set()
    start = time.time()
    peak_kb = 0

    # Admit a unit while the declared peaks of the running ones leave room
    while waiting or running:
        reserved = sum(estimates[unit] for unit in running)
        for unit in list(waiting):
            # Start a parent once its blocks have written their abstracts
            if any(block in failed for block in blocks[unit]):
                print(f"pnr: {unit} not started, a block failed", flush=True)
                failed.add(unit)
                waiting.remove(unit)
                continue
            if any(block in waiting or block in running for block in blocks[unit]):
                continue
            if running and reserved + estimates[unit] > args.memory_gb:
                continue
            print(f"pnr: {unit} BUILD={args.build} started ({estimates[unit]:g} GB declared), "
                  f"log in {args.work}/{run_name(unit, args.build)}.log", flush=True)
            running[unit] = subprocess.Popen(unit_command(unit, args), shell=True, env=dict(os.environ, TMPDIR="/tmp"))
            reserved += estimates[unit]
            waiting.remove(unit)
        time.sleep(10)
        peak_kb = max(peak_kb, sum(tree_rss_kb(process.pid) for process in running.values()))
        for unit, process in list(running.items()):
            if process.poll() is not None:
                if process.returncode != 0:
                    failed.add(unit)
                del running[unit]

    # Report the run as a whole
    wall = time.time() - start
    print(f"pnr: {len(args.units)} units in {wall:.0f} s, peak resident memory of the flows together "
          f"{peak_kb / 1048576:.1f} GB (sampled every 10 s)")
    return 0


if __name__ == "__main__":
    sys.exit(main())
