#!/usr/bin/env python3
"""Runs the test list through `make sim` and prints one closing line of counts."""
import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time


def parse_list(path):
    tests = []
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line = raw.split("#", 1)[0].split()
        if not line:
            continue
        if len(line) < 3 or not line[2].isdigit() or any(w not in ("known",) for w in line[3:]):
            sys.exit(f"{path}:{number}: cannot parse '{raw}'")
        tests.append({"suite": line[0], "test": line[1], "seed": line[2], "known": "known" in line[3:]})
    return tests


def run(test, build, timeout):
    name = f"{test['suite']}.{test['test']}.{test['seed']}"
    log = pathlib.Path(build) / f"{name}.log"
    start = time.time()
    cmd = ["make", "-s", "sim", f"SUITE={test['suite']}", f"TEST={test['test']}",
           f"SEED={test['seed']}", f"BUILD={pathlib.Path(build) / name}"]
    try:
        proc = subprocess.run(cmd, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, timeout=timeout)
        out = proc.stdout.decode(errors="replace")
        code = proc.returncode
    except subprocess.TimeoutExpired as exc:
        out = (exc.stdout or b"").decode(errors="replace") + "\nwall-clock time-out\n"
        code = -1
    log.write_text(out)
    passed = code == 0 and re.search(rf"^PASS {re.escape(test['test'])}\b", out, re.M) is not None
    failed_line = re.search(r"^(FAIL .*)$", out, re.M)
    figures = re.search(rf"^PASS {re.escape(test['test'])}\b(.*)$", out, re.M)
    detail = figures.group(1).strip() if passed and figures else (
        failed_line.group(1) if failed_line else f"exit {code}, no PASS line")
    return name, passed, detail, time.time() - start


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=900)
    args = parser.parse_args()
    tests = parse_list(args.list)
    if not tests:
        sys.exit("no tests in the list")
    pathlib.Path(args.build).mkdir(parents=True, exist_ok=True)
    known = {f"{t['suite']}.{t['test']}.{t['seed']}": t["known"] for t in tests}
    counts = {"passed": 0, "failed": 0, "known": 0}
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run, t, args.build, args.timeout) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            name, passed, detail, seconds = future.result()
            if passed:
                counts["passed"] += 1
                verdict = "PASS" if not known[name] else "PASS (listed as known issue)"
            elif known[name]:
                counts["known"] += 1
                verdict = "KNOWN"
            else:
                counts["failed"] += 1
                verdict = "FAIL"
            print(f"{verdict:6} {name:50} {seconds:6.1f}s  {detail}", flush=True)
    print(f"known issues failing: {counts['known']}")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
