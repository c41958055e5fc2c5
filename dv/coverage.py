#!/usr/bin/env python3
"""Line and branch coverage of the RTL from the test list, with exclusions and cover properties."""
import argparse
import collections
import concurrent.futures
import fnmatch
import os
import pathlib
import re
import shlex
import subprocess
import sys
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from run_tests import parse_list, timed_run  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parent.parent
# slow-path code stays at -O0: the top level's coverage tables land in one huge constructor, and
# that one file took over half an hour at -O1
BUILD_OPTIONS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--coverage-line", "--coverage-user", "--x-assign", "unique", "--x-initial", "unique",
    "-MAKEFLAGS", "OPT_FAST=-O1", "-LDFLAGS", "-llz4",
]


BUILD_TIMEOUT = 4 * 3600


class StepError(Exception):
    pass


def parse_suite(text):
    fields = text.split("|")
    if len(fields) != 6:
        raise StepError(f"cannot parse suite '{text}'")
    name, top, params, plus, dpi, files = (f.strip() for f in fields)
    return {"name": name, "top": top, "params": params.split(), "plus": plus.split(),
            "dpi": dpi.split(), "files": shlex.split(files)}


def build(suite, folder, jobs, extra_files):
    obj = folder / "obj"
    obj.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator", *BUILD_OPTIONS, "--top-module", suite["top"], "-Mdir", str(obj),
           "--build-jobs", str(jobs), *[f"-G{p}" for p in suite["params"]], *suite["files"],
           *extra_files, str(ROOT / "dv/common/jg_lz4_dpi.c"),
           *[str(ROOT / c) for c in suite["dpi"]]]
    log = folder / "build.log"
    code, seconds, processor = timed_run(cmd, log, BUILD_TIMEOUT, cwd=folder,
                                         header=" ".join(shlex.quote(c) for c in cmd) + "\n")
    binary = obj / f"V{suite['top']}"
    if code != 0 or not binary.exists():
        tail = "".join(open(log, errors="replace").readlines()[-12:])
        raise StepError(f"build of {suite['name']} failed (exit {code}), see {log}, which ends:\n{tail}")
    return binary, seconds, processor


def run(suite, test, binary, folder, timeout, random_start):
    name = f"{test['suite']}.{test['test']}.{test['seed']}"
    work = folder / name
    work.mkdir(parents=True, exist_ok=True)
    data = work / "coverage.dat"
    if data.exists():
        data.unlink()
    seed = test["seed"]
    # variables left uninitialised start from the test's seed, as in the simulator
    start_state = ["+verilator+rand+reset+2"] if random_start else []
    cmd = [str(binary), f"+test={test['test']}", f"+seed={seed}", *suite["plus"],
           f"+verilator+seed+{seed}", *start_state, f"+verilator+coverage+file+{data}"]
    code, seconds, processor = timed_run(cmd, work / "run.log", timeout, cwd=work)
    out = (work / "run.log").read_text(errors="replace")
    passed = code == 0 and re.search(rf"^PASS {re.escape(test['test'])}\b", out, re.M) is not None
    failed = re.search(r"^(FAIL .*)$", out, re.M)
    detail = "" if passed else (failed.group(1) if failed else f"exit {code}, no PASS line")
    return name, passed, detail, data if data.exists() else None, seconds, processor


def read_points(path):
    """Line and branch points by source, and cover properties by module and label."""
    points, covers = {}, {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for raw in open(path, encoding="utf-8", errors="replace"):
        if not raw.startswith("C "):
            continue
        match = pattern.match(raw.rstrip("\n"))
        if not match:
            raise StepError(f"{path}: cannot parse '{raw.strip()[:80]}'")
        keys = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
        source = pathlib.Path(os.path.normpath(keys["f"]))
        try:
            source = source.relative_to(ROOT)
        except ValueError:
            continue
        kind, _, module = keys["page"].partition("/")
        if kind == "v_user" and keys.get("t") == "user":
            cover = covers.setdefault((module, keys.get("o", "")), {
                "count": 0, "where": f"{source}:{keys['l']}", "instances": set()})
            cover["count"] += int(match.group(2))
            cover["instances"].add(keys.get("h", ""))
            continue
        key = (str(source), int(keys["l"]), keys.get("n", ""), kind, keys.get("o", ""))
        entry = points.setdefault(key, [0, keys.get("S", keys["l"])])
        entry[0] += int(match.group(2))
    return points, covers


def read_exclusions(path):
    """Line and branch rules, and waivers of cover properties (first field 'cover')."""
    rules, waivers = [], []
    for number, raw in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
        if not raw.strip() or raw.lstrip().startswith("#"):
            continue
        fields = [f.strip() for f in raw.split("|")]
        if len(fields) != 3 or not all(fields):
            raise StepError(f"{path}:{number}: needs a file pattern, a source pattern and a reason")
        rule = {"files": fields[0], "text": fields[1], "reason": fields[2],
                "where": f"{path}:{number}", "used": 0}
        (waivers if fields[0] == "cover" else rules).append(rule)
    return rules, waivers


def waiver_of(module, label, waivers):
    for waiver in waivers:
        if fnmatch.fnmatch(label, waiver["text"]) or fnmatch.fnmatch(f"{module}.{label}", waiver["text"]):
            waiver["used"] += 1
            return waiver
    return None


def synthesis_off_lines(text):
    """Lines inside `ifndef SYNTHESIS regions, nesting counted."""
    lines, depth, inside = set(), 0, 0
    for number, line in enumerate(text.splitlines(), 1):
        word = line.strip().split()[:2]
        if word[:1] in (["`ifdef"], ["`ifndef"]):
            depth += 1
            if word == ["`ifndef", "SYNTHESIS"] and not inside:
                inside = depth
        if inside:
            lines.add(number)
        if word[:1] == ["`endif"]:
            if inside == depth:
                inside = 0
            depth -= 1
    return lines


def function_lines(text, name):
    lines, inside = set(), False
    for number, line in enumerate(text.splitlines(), 1):
        if re.search(rf"\bfunction\b.*\b{re.escape(name)}\s*\(", line):
            inside = True
        if inside:
            lines.add(number)
        if inside and re.match(r"\s*endfunction\b", line):
            inside = False
    return lines


def span_lines(span):
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        if first.isdigit():
            lines.update(range(int(first), int(last or first) + 1))
    return lines


def excluded(point, rules, sources):
    path, line = point[0], point[1]
    if path not in sources:
        sources[path] = (ROOT / path).read_text().splitlines()
        sources[path + "#synth"] = synthesis_off_lines("\n".join(sources[path]))
    text = sources[path][line - 1] if line <= len(sources[path]) else ""
    for rule in rules:
        if not fnmatch.fnmatch(path, rule["files"]):
            continue
        if rule["text"] == "`ifndef SYNTHESIS":
            hit = line in sources[path + "#synth"]
        elif rule["text"].startswith("function "):
            hit = line in function_lines("\n".join(sources[path]), rule["text"].split()[1])
        else:
            hit = re.search(rule["text"], text) is not None
        if hit:
            rule["used"] += 1
            return rule
    return None


def unit_of(path):
    parts = pathlib.Path(path).parts
    return parts[1] if len(parts) > 2 else parts[0]


def cover_names(path):
    return re.findall(r"\b(cp_\w+)\s*:\s*cover\s+property", pathlib.Path(path).read_text())


def build_and_run(args, suites, tests, build_root, points_file):
    # each suite runs its tests as soon as its binary exists
    known = {f"{t['suite']}.{t['test']}.{t['seed']}": t["known"] for t in tests}
    data_files, broken = [], []
    build_processor, run_processor = 0.0, 0.0
    with concurrent.futures.ThreadPoolExecutor(max_workers=3) as builders, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as runners:
        order = sorted(suites, key=lambda s: not s.startswith("top"))
        pending = {builders.submit(build, suites[s], build_root / s, args.build_jobs,
                                   [str(points_file)] if s in args.points_suites.split() else []): s
                   for s in order}
        runs = []
        for future in concurrent.futures.as_completed(pending):
            name = pending[future]
            try:
                binary, seconds, processor = future.result()
            except StepError as exc:
                broken.append(str(exc))
                print(f"BUILD  {name:50} failed", flush=True)
                continue
            print(f"BUILD  {name:50} {seconds:6.1f}s {processor:6.1f}s", flush=True)
            build_processor += processor
            random_start = name in args.random_start_suites.split()
            runs += [runners.submit(run, suites[name], t, binary, build_root / name, args.timeout,
                                    random_start)
                     for t in tests if t["suite"] == name]
        for future in concurrent.futures.as_completed(runs):
            name, passed, detail, data, seconds, processor = future.result()
            verdict = "PASS" if passed else ("KNOWN" if known[name] else "FAIL")
            print(f"{verdict:6} {name:50} {seconds:6.1f}s {processor:6.1f}s  {detail}", flush=True)
            run_processor += processor
            if data:
                data_files.append(str(data))
            if not passed and not known[name]:
                broken.append(f"{name} failed: {detail}")
            if passed and not data:
                broken.append(f"{name} wrote no coverage data")
    print(f"processor time: builds {build_processor:.0f} s, runs {run_processor:.0f} s", flush=True)
    return data_files, broken


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--list", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--points", required=True, help="bind module of the cover points")
    parser.add_argument("--points-suites", default="top_full top_small")
    parser.add_argument("--random-start-suites", default="top_full top_small",
                        help="suites whose runs start every variable from a random value")
    parser.add_argument("--suite", action="append", default=[], help="NAME|TOP|PARAMS|PLUS|DPI|FILES")
    parser.add_argument("--jobs", type=int, default=8)
    parser.add_argument("--build-jobs", type=int, default=4)
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--report-only", action="store_true",
                        help="merge and report the data of the last runs without building")
    args = parser.parse_args()
    start = time.time()
    build_root = pathlib.Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)

    suites = {s["name"]: s for s in map(parse_suite, args.suite)}
    tests = [t for t in parse_list(args.list, "coverage") if t["suite"] in suites]
    if not suites or not tests:
        raise StepError("no suite or no test to run")
    rules, waivers = read_exclusions(args.exclude)
    points_file = pathlib.Path(args.points).resolve()
    names = cover_names(points_file)
    if not names:
        raise StepError(f"no cover property in {points_file}")

    data_files, broken = [], []
    if args.report_only:
        data_files = sorted(str(p) for s in suites for p in (build_root / s).glob("*/coverage.dat"))
    else:
        data_files, broken = build_and_run(args, suites, tests, build_root, points_file)

    # merge
    if not data_files:
        raise StepError("no coverage data written")
    merged = build_root / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *data_files], check=True,
                   stdout=subprocess.DEVNULL)
    subprocess.run(["verilator_coverage", "--annotate", str(build_root / "annotated"),
                    "--annotate-min", "1", str(merged)], check=True, stdout=subprocess.DEVNULL)
    points, covers = read_points(merged)

    # line and branch figures of the rtl
    # a source line counts as covered only when every block that holds it ran
    sources, table, missed, lines = {}, collections.defaultdict(lambda: [0, 0, 0, 0]), [], {}
    for key, (count, span) in sorted(points.items()):
        path, line, _, kind, comment = key
        if not path.startswith("rtl/") or kind not in ("v_line", "v_branch"):
            continue
        if excluded(key, rules, sources):
            continue
        if kind == "v_line":
            for number in span_lines(span) or {line}:
                lines[(path, number)] = lines.get((path, number), True) and count > 0
        else:
            for unit in (unit_of(path), "total"):
                table[unit][2] += 1
                table[unit][3] += count > 0
        if count == 0:
            missed.append(f"{path}:{line} {comment}")
    for (path, _), hit in lines.items():
        for unit in (unit_of(path), "total"):
            table[unit][0] += 1
            table[unit][1] += hit
    (build_root / "uncovered.txt").write_text("\n".join(missed) + "\n")
    stale = [r["where"] for r in rules if r["used"] == 0]
    if stale:
        broken.append("exclusions matching no point: " + ", ".join(stale))

    def percent(hit, total):
        return 100.0 * hit / total if total else 0.0

    print(f"\n{'unit':12} {'lines':>16} {'branches':>16}")
    for unit in sorted(table, key=lambda u: (u == "total", u)):
        lines, lines_hit, branches, branches_hit = table[unit]
        print(f"{unit:12} {lines_hit:5}/{lines:5} {percent(lines_hit, lines):5.1f}%"
              f" {branches_hit:5}/{branches:5} {percent(branches_hit, branches):5.1f}%")
    for rule in rules:
        print(f"excluded {rule['used']:4} points: {rule['files']} {rule['text']} ({rule['reason']})")

    # every cover property of the design and the testbenches, wherever it was bound
    print(f"\n{'cover property':52} {'hits':>10}  source")
    def order(item):
        path, _, line = item[1]["where"].rpartition(":")
        return path, int(line), item[0][1]

    for (module, label), cover in sorted(covers.items(), key=order):
        waiver = None if cover["count"] else waiver_of(module, label, waivers)
        state = "" if cover["count"] else (f"waived: {waiver['reason']}" if waiver else "NOT HIT")
        print(f"{module + '.' + label:52} {cover['count']:10}  {cover['where']} {state}")
        if not cover["count"] and not waiver:
            broken.append(f"cover property {module}.{label} ({cover['where']}) never hit")
    labels = {label for _, label in covers}
    for name in names:
        if name not in labels:
            broken.append(f"cover property {name} of {points_file.name} has no coverage data")
    stale_waivers = [w["where"] for w in waivers if w["used"] == 0]
    if stale_waivers:
        broken.append("cover waivers matching no unhit cover property: " + ", ".join(stale_waivers))
    print(f"\nuncovered points in {build_root / 'uncovered.txt'}, annotated sources in "
          f"{build_root / 'annotated'}, {time.time() - start:.0f}s")
    total = table["total"]
    figure = min(percent(total[1], total[0]), percent(total[3], total[2]))
    for problem in broken:
        print(f"ERROR {problem}")
    if figure < args.target:
        print(f"FAIL coverage {figure:.1f}% below {args.target:.0f}%")
        return 1
    if broken:
        print(f"FAIL coverage {figure:.1f}% from an incomplete run ({len(broken)} errors)")
        return 1
    print(f"PASS coverage {figure:.1f}% (lines and branches at least {args.target:.0f}%)")
    return 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (StepError, subprocess.CalledProcessError, OSError) as exc:
        print(f"ERROR {exc}")
        sys.exit(2)
