#!/usr/bin/env python3
"""Applies each planted test bug of the mutant table to a copy of the tree and runs its test.

A mutant is killed when its test fails: a FAIL line, a failed assertion or the testbench's
cycle watchdog. A build error or a wall-clock time-out is not a kill. The table rows are
deliberate test bugs and never enter the design.

A row whose test is eqy:NAME:- is proved equivalent by dv/mutants/eqy/NAME.eqy, with the
untouched tree as gold and the mutated copy as gate. Only a passing proof counts. A row whose
test is waived:-:- needs a reason in dv/mutants/waivers.tsv, and at most two rows may be waived.
"""
import argparse
import concurrent.futures
import pathlib
import re
import shutil
import subprocess
import sys

COPY = ["rtl", "dv", "tools", "lint", "Makefile"]
PROOF_COPY = ["rtl", "dv/models"]
MAX_WAIVED = 2


def apply_in(path, row, number):
    lines = path.read_text().splitlines(keepends=True)
    candidates = [number] + [i for i in range(len(lines)) if i != number]
    for index in candidates:
        if 0 <= index < len(lines) and lines[index].strip() == row["old"]:
            lines[index] = lines[index].replace(row["old"], row["new"], 1)
            path.write_text("".join(lines))
            return True
    return False


def apply(root, row):
    # the drawn line is looked for at its number, then anywhere in its file, then in the
    # other files of its unit, where a later split of the file may have moved it
    path = root / row["file"]
    if path.exists() and apply_in(path, row, int(row["line"]) - 1):
        return True
    for other in sorted(path.parent.glob("*.sv")):
        if other != path and apply_in(other, row, -1):
            return True
    return False


def prove(row, source, work, timeout, name):
    for side in ("gold", "gate"):
        for part in PROOF_COPY:
            shutil.copytree(source / part, work / side / part, ignore=shutil.ignore_patterns("build"))
    if not apply(work / "gate", row):
        return row, "line gone", ""
    script = source / "dv" / "mutants" / "eqy" / f"{name}.eqy"
    induction = script.with_suffix(".ys")
    if induction.is_file():
        # a register-matched induction, where a partitioned proof does not finish
        cmd = ["yosys", "-q", "-l", "proof.log", str(induction)]
    elif script.is_file():
        cmd = ["eqy", "-f", "-j", "2", "-d", "proof", str(script)]
    else:
        return row, "proof missing", str(script.name)
    try:
        proc = subprocess.run(cmd, cwd=work, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                              timeout=timeout)
    except subprocess.TimeoutExpired:
        return row, "proof time-out", ""
    out = proc.stdout.decode(errors="replace")
    (work / "run.log").write_text(out)
    if proc.returncode == 0 and (induction.is_file() or re.search(r"DONE \(PASS", out)):
        return row, "proved equivalent", name
    failed = re.search(r"^.*Failed to prove.*$", out, re.M)
    return row, "not proved", failed.group(0)[-100:] if failed else f"exit status {proc.returncode}"


def run(row, source, build, timeout, waivers):
    work = pathlib.Path(build) / row["id"]
    if work.exists():
        shutil.rmtree(work)
    work.mkdir(parents=True)
    suite, test, seed = row["test"].split(":")
    if suite == "waived":
        reason = waivers.get(row["id"], "")
        return row, ("waived" if reason else "waiver without reason"), reason[:100]
    if suite == "eqy":
        return prove(row, source, work, timeout, test)
    for name in COPY:
        target = source / name
        if target.is_dir():
            shutil.copytree(target, work / name, ignore=shutil.ignore_patterns("build"))
        else:
            shutil.copy2(target, work / name)
    if not apply(work, row):
        return row, "line gone", ""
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
    parser.add_argument("--waivers", default="dv/mutants/waivers.tsv")
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()
    source = pathlib.Path(".").resolve()
    waivers = {}
    for line in pathlib.Path(args.waivers).read_text().splitlines()[1:]:
        ident, reason = line.split("\t", 1)
        waivers[ident] = reason.strip()
    rows = []
    text = pathlib.Path(args.table).read_text().splitlines()
    header = text[0].split("\t")
    for line in text[1:]:
        row = dict(zip(header, line.split("\t")))
        if not args.only or row["id"] in args.only:
            rows.append(row)
    # the proofs and the top-level tests take longest, so they start first
    rows.sort(key=lambda r: (not r["test"].startswith("eqy:"), not r["test"].startswith("top_")))
    waived = [line for line in text[1:] if line.split("\t")[-1].startswith("waived:")]
    counts = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, r, source, args.build, args.timeout, waivers) for r in rows]
        for future in concurrent.futures.as_completed(futures):
            row, verdict, detail = future.result()
            counts[verdict] = counts.get(verdict, 0) + 1
            print(f"{row['id']}  {verdict:20} {row['file']}:{row['line']}  {detail}", flush=True)
    print(", ".join(f"{v} {k}" for k, v in sorted(counts.items())))
    settled = sum(counts.get(v, 0) for v in ("killed", "proved equivalent", "waived"))
    print(f"{settled} passed, {len(rows) - settled} failed")
    if len(waived) > MAX_WAIVED:
        print(f"{len(waived)} rows of the table waived, at most {MAX_WAIVED} allowed")
        return 1
    return 0 if settled == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
