#!/usr/bin/env python3
"""Applies each planted test bug of the mutant table to a copy of the tree and runs its test.

A mutant is killed when its test fails: a FAIL line, a failed assertion or the testbench's
cycle watchdog. A build error or a wall-clock time-out is not a kill. The table rows are
deliberate test bugs and never enter the design.
"""
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

COPY = ["rtl", "dv", "tools", "lint", "Makefile"]


def apply(root, row):
    path = root / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    number = int(row["line"]) - 1
    candidates = [number] + [i for i in range(len(lines)) if i != number]
    for index in candidates:
        if index < len(lines) and lines[index].strip() == row["old"]:
            lines[index] = lines[index].replace(row["old"], row["new"], 1)
            path.write_text("".join(lines))
            return True
    return False


def run(row, source, build, timeout):
    work = pathlib.Path(build) / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    for name in COPY:
        target = source / name
        if target.is_dir():
            shutil.copytree(target, work / name, ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy2(target, work / name)
    if not apply(work, row):
        return row, "line gone", ""
    suite, test, seed = row["test"].split(":")
    cmd = ["make", "-s", "sim", f"SUITE={suite}", f"TEST={test}", f"SEED={seed}",
           f"BUILD={work / 'build'}"]
    try:
        proc = subprocess.run(cmd, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "time-out, not a kill", ""
    out = proc.stdout.decode(errors="replace")
    (work / "run.log").write_text(out)
    ran = re.search(r"^(PASS|FAIL)\b|assert|watchdog", out, re.M | re.I) is not None
    if proc.returncode == 0 and re.search(rf"^PASS {re.escape(test)}\b", out, re.M):
        return row, "survived", ""
    if not ran:
        return row, "does not build", out[-300:]
    reason = re.search(r"^(FAIL .*)$", out, re.M)
    return row, "killed", reason.group(1)[:100] if reason else "assertion or exit status"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--build", required=True)
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()
    source = pathlib.Path(".").resolve()
    rows = []
    text = pathlib.Path(args.table).read_text().splitlines()
    header = text[0].split("\t")
    for line in text[1:]:
        row = dict(zip(header, line.split("\t")))
        if not args.only or row["id"] in args.only:
            rows.append(row)
    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, r, source, args.build, args.timeout) for r in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, detail = future.result()
            counts[verdict] = counts.get(verdict, 0) + 1
            print(f"{row['id']}  {verdict:20} {row['file']}:{row['line']}  {detail}", flush=True)
    print(", ".join(f"{v} {k}" for k, v in sorted(counts.items())))
    killed = counts.get("killed", 0)
    print(f"{killed} passed, {len(rows) - killed} failed")
    return 0 if killed == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
