"""Seed sweep of the top-level and unit tests"""

import argparse
import os
import re
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor, as_completed
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
DEFAULT_FILES = ("traffic", "fences", "spaces", "modes", "ad", "corners")
UNIT_FILES = ("unit/l1/test_l1", "unit/l1/test_chk", "unit/mem/test_mem", "unit/net/test_net",
              "unit/slice/test_slice", "unit/slice/test_slice_napot", "unit/slice/test_slice_pipeline",
              "unit/slice/test_slice_range")
ERROR_PATTERN = re.compile(r"( ERROR |%Error|Assertion failed|AssertionError)")


def parse_seeds(text):
    """Turn "2-5 9" into [2, 3, 4, 5, 9]."""
    seeds = []
    for part in text.replace(",", " ").split():
        if "-" in part:
            first, last = part.split("-")
            seeds += range(int(first), int(last) + 1)
        else:
            seeds.append(int(part))
    return seeds


def parse_states(text):
    """Turn "own 1 3-4" into ["own", "1", "3", "4"], where own is the initial state of each run's seed."""
    states = []
    for part in text.replace(",", " ").split():
        states += ["own"] if part == "own" else [str(seed) for seed in parse_seeds(part)]
    return states


def run_label(seed, state):
    """Return the suffix of a run's folder and log, which names the initial state unless it is the seed's own."""
    return f"seed{seed}" if state == "own" else f"seed{seed}_state{state}"


def file_of(name):
    """Return the test file of a name, test_top_<name>.py for a top-level file or dv/<name>.py with a folder."""
    if "/" in name:
        return REPO / "dv" / f"{name}.py"
    return REPO / "dv" / "top" / f"test_top_{name}.py"


def expand_files(text):
    """Turn the file list into names, with "unit" standing for every unit test file."""
    names = []
    for name in text.split():
        names += UNIT_FILES if name == "unit" else [name]
    return names


def cases_of(results):
    """Return (case, passed, first message) for every case of one cocotb results file."""
    rows = []
    for case in ElementTree.parse(results).iter("testcase"):
        problem = case.find("failure")
        if problem is None:
            problem = case.find("error")
        message = "" if problem is None else (problem.get("message") or problem.text or "").strip()
        rows.append((case.get("name"), problem is None, message.splitlines()[0][:200] if message else ""))
    return rows


def first_error(log_text):
    """Return the first checker, scoreboard or simulator error line of a log."""
    for line in log_text.splitlines():
        if ERROR_PATTERN.search(line):
            return line.strip()[:300]
    return ""


def run_one(build, logs, name, seed, state):
    """Run one test file at one seed and return its summary row."""
    path = file_of(name)
    stem = f"{name.replace('/', '_')}_{run_label(seed, state)}"
    log = logs / f"{stem}.log"
    results = logs / stem
    env = dict(os.environ, BSW_SEED=str(seed), BSW_BUILD_DIR=str(build), BSW_RESULTS_DIR=str(results))
    env.pop("BSW_VERILATOR_SEED", None)
    if state != "own":
        env["BSW_VERILATOR_SEED"] = state

    # Remove the results of an earlier run, so a crash is never read as a pass
    results.mkdir(parents=True, exist_ok=True)
    for stale in results.glob("*.result.xml"):
        stale.unlink()
    start = time.time()
    with log.open("w") as handle:
        code = subprocess.call([sys.executable, "-m", "pytest", "-q", "-p", "no:xdist", str(path)],
                               cwd=REPO, env=env, stdout=handle, stderr=subprocess.STDOUT)
    seconds = time.time() - start
    text = log.read_text(errors="replace")
    cases = [case for found in sorted(results.glob("*.result.xml")) for case in cases_of(found)]
    failed = [case for case in cases if not case[1]]
    verdict = "pass" if code == 0 and cases and not failed else "FAIL"
    detail = "; ".join(f"{case}: {message}" for case, _, message in failed)
    if not cases:
        detail = f"no case results found in {results}"
    if verdict == "FAIL":
        detail = (detail + " | " if detail else "") + first_error(text)
    return name, seed, state, verdict, round(seconds), len(cases), detail


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seeds", default="2-11", help="seeds, for example 2-20 or 3,7")
    parser.add_argument("--files", default=" ".join(DEFAULT_FILES),
                        help="top-level files without test_top_, unit files as unit/l1/test_l1, or unit for all")
    parser.add_argument("--states", default=os.environ.get("BSW_VERILATOR_SEED") or "own",
                        help="initial states, own or seeds, for example own 1 or 2-6 (BSW_VERILATOR_SEED or own)")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("BSW_JOBS", "2")))
    parser.add_argument("--results", default=None, help="summary table, appended to")
    args = parser.parse_args()

    build = Path(os.environ.get("BSW_BUILD_DIR", REPO / "build")).resolve()
    logs = build / "sweep"
    logs.mkdir(parents=True, exist_ok=True)
    results = Path(args.results) if args.results else logs / "results.tsv"

    # Skip runs that an earlier sweep already recorded
    done = set()
    if results.is_file():
        for line in results.read_text().splitlines()[1:]:
            fields = line.split("\t")
            if len(fields) > 3:
                done.add((fields[0], int(fields[1]), fields[2]))
    else:
        results.write_text("file\tseed\tstate\tverdict\tseconds\tcases\tfirst failure\n")

    states = parse_states(args.states)
    runs = [(name, seed, state) for state in states for seed in parse_seeds(args.seeds)
            for name in expand_files(args.files) if (name, seed, state) not in done]
    print(f"sweep: {len(runs)} runs from initial states {' '.join(states)}, {args.jobs} at a time, logs in {logs}",
          flush=True)
    failures = 0
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, build, logs, *run) for run in runs]
        for future in as_completed(futures):
            row = future.result()
            failures += row[3] != "pass"
            with results.open("a") as handle:
                handle.write("\t".join(str(field) for field in row) + "\n")
            print(f"sweep: {row[0]} seed {row[1]} state {row[2]}: {row[3]} in {row[4]} s, {row[5]} cases {row[6]}",
                  flush=True)
    print(f"sweep: {len(runs)} runs, {failures} failed", flush=True)
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
