#!/usr/bin/env python3
"""Runs the test list through `make sim` and prints one closing line of counts."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import threading
import time


# known: fails in both targets; known-test or known-coverage: fails in that target's simulator only
KNOWN = {"known": ("test", "coverage"), "known-test": ("test",), "known-coverage": ("coverage",)}
# a seed that runs in one target alone
ONLY = {"test-only": "test", "coverage-only": "coverage"}


def parse_list(path, target):
    """Runs of the list for target, the longest first by their seconds= figures."""
    tests = []
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        line, _, comment = raw.partition("#")
        line = line.split()
        if not line:
            continue
        words = [w for w in line[3:] if not re.fullmatch(r"seconds=\d+", w)]
        seconds = [int(w[8:]) for w in line[3:] if w not in words]
        if (len(line) < 3 or not line[2].isdigit() or len(seconds) > 1
                or any(w not in KNOWN and w not in ONLY for w in words)
                or sum(w in ONLY for w in words) > 1):
            sys.exit(f"{path}:{number}: cannot parse '{raw}'")
        if any(w in KNOWN and w != "known" for w in words) and not comment.strip():
            sys.exit(f"{path}:{number}: a run known in one target needs its reason after '#'")
        if any(ONLY[w] != target for w in words if w in ONLY):
            continue
        known = any(target in KNOWN[w] for w in words if w in KNOWN)
        tests.append({"suite": line[0], "test": line[1], "seed": line[2], "known": known,
                      "seconds": seconds[0] if seconds else 0})
    tests.sort(key=lambda t: -t["seconds"])
    return tests


def timed_run(cmd, log, timeout, cwd=None, header=""):
    """Runs cmd with its output in log; gives exit status, wall and processor seconds."""
    start = time.time()
    expired = threading.Event()

    def expire(group):
        expired.set()
        os.killpg(group, signal.SIGKILL)

    with open(log, "wb") as out:
        out.write(header.encode())
        out.flush()
        proc = subprocess.Popen(cmd, stdout=out, stderr=subprocess.STDOUT, cwd=cwd,
                                start_new_session=True)
        timer = threading.Timer(timeout, expire, (proc.pid,))
        timer.start()
        _, status, usage = os.wait4(proc.pid, 0)
        timer.cancel()
        proc.returncode = os.waitstatus_to_exitcode(status)
        if expired.is_set():
            out.write(b"\nwall-clock time-out\n")
    code = -1 if expired.is_set() else proc.returncode
    return code, time.time() - start, usage.ru_utime + usage.ru_stime


def shared_dpi(suites, build):
    """Builds the DPI object of each suite once, for every run of the suite to link."""
    folder = pathlib.Path(build) / "dpi"
    targets = [str(folder / s / "dpi.so") for s in suites]
    subprocess.run(["make", "-s", f"BUILD={folder}", *targets], check=True)
    return {s: folder / s / "dpi.so" for s in suites}


def run(test, build, timeout, dpi=None):
    name = f"{test['suite']}.{test['test']}.{test['seed']}"
    log = pathlib.Path(build) / f"{name}.log"
    # a link to the shared object is newer than its sources, so make does not compile it again
    if dpi:
        local = pathlib.Path(build) / name / test["suite"] / "dpi.so"
        local.parent.mkdir(parents=True, exist_ok=True)
        if local.exists():
            local.unlink()
        os.link(dpi, local)
    cmd = ["make", "-s", "sim", f"SUITE={test['suite']}", f"TEST={test['test']}",
           f"SEED={test['seed']}", f"BUILD={pathlib.Path(build) / name}"]
    code, seconds, processor = timed_run(cmd, log, timeout)
    out = log.read_text(errors="replace")
    passed = code == 0 and re.search(rf"^PASS {re.escape(test['test'])}\b", out, re.M) is not None
    failed_line = re.search(r"^(FAIL .*)$", out, re.M)
    figures = re.search(rf"^PASS {re.escape(test['test'])}\b(.*)$", out, re.M)
    detail = figures.group(1).strip() if passed and figures else (
        failed_line.group(1) if failed_line else f"exit {code}, no PASS line")
    return name, passed, detail, seconds, processor


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--build", required=True)
    parser.add_argument("--timeout", type=int, default=3600)
    args = parser.parse_args()
    tests = parse_list(args.list, "test")
    if not tests:
        sys.exit("no tests in the list")
    pathlib.Path(args.build).mkdir(parents=True, exist_ok=True)
    known = {f"{t['suite']}.{t['test']}.{t['seed']}": t["known"] for t in tests}
    counts = {"passed": 0, "failed": 0, "known": 0}
    start, processor_total = time.time(), 0.0
    dpi = shared_dpi(sorted({t["suite"] for t in tests}), args.build)
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(run, t, args.build, args.timeout, dpi[t["suite"]]) for t in tests]
        for future in concurrent.futures.as_completed(futures):
            name, passed, detail, seconds, processor = future.result()
            processor_total += processor
            if passed:
                counts["passed"] += 1
                verdict = "PASS" if not known[name] else "PASS (listed as known issue)"
            elif known[name]:
                counts["known"] += 1
                verdict = "KNOWN"
            else:
                counts["failed"] += 1
                verdict = "FAIL"
            print(f"{verdict:6} {name:50} {seconds:6.1f}s {processor:6.1f}s  {detail}", flush=True)
    print(f"{len(tests)} runs in {time.time() - start:.0f} s wall, {processor_total:.0f} s processor")
    print(f"known issues failing: {counts['known']}")
    print(f"{counts['passed']} passed, {counts['failed']} failed")
    return 1 if counts["failed"] else 0


if __name__ == "__main__":
    sys.exit(main())
