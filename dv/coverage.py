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
import signal
import subprocess
import sys
import threading
import time

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
from run_tests import parse_list, timed_run  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parent.parent
# The generated code is compiled by make from here rather than by --build, so that every suite
# links one shared copy of the Verilator runtime and each suite gets its own optimisation level.
VERILATE_OPTIONS = [
    "--cc", "--exe", "--main", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--coverage-line", "--coverage-user", "--x-assign", "unique", "--x-initial", "unique",
    "-LDFLAGS", "-llz4",
]
# The grouping is fixed rather than taken from the job count, so that every machine compiles the
# same units, and none of the top level's units takes over about 2 GB.
OUTPUT_GROUPS = 6
RUNTIME = ["verilated", "verilated_dpi", "verilated_cov", "verilated_covergroup", "verilated_timing",
           "verilated_threads"]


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


def timed(cmd, log, timeout, cwd, append=False):
    """Runs cmd with its output in log; gives exit status, wall and processor seconds, peak kB."""
    start = time.time()
    expired = threading.Event()

    def expire(group):
        expired.set()
        os.killpg(group, signal.SIGKILL)

    with open(log, "ab" if append else "wb") as out:
        out.write((" ".join(shlex.quote(str(c)) for c in cmd) + "\n").encode())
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
    return code, time.time() - start, usage.ru_utime + usage.ru_stime, usage.ru_maxrss


def tail(log):
    return "".join(open(log, errors="replace").readlines()[-12:])


def make_args(obj, prefix, jobs, optimise):
    # slow-path code stays at -O0: the coverage tables and the start values of every variable land in
    # constructors of several MB each
    fast = "-O1" if optimise else "-O0"
    return ["make", "-C", str(obj), "-f", f"{prefix}.mk", "-j", str(jobs), f"OPT_FAST={fast}",
            "OPT_SLOW=-O0"]


def build_runtime(folder, jobs):
    """Verilator's runtime, compiled once with the options of every suite and linked into each."""
    obj = folder / "obj"
    obj.mkdir(parents=True, exist_ok=True)
    top = folder / "jg_cov_runtime.sv"
    # the delay turns on the timing switch, which the runtime is compiled with
    top.write_text("module jg_cov_runtime;\n  initial #1 $finish;\nendmodule\n")
    log = folder / "build.log"
    code, seconds, processor, peak = timed(
        ["verilator", *VERILATE_OPTIONS, "--top-module", "jg_cov_runtime", "-Mdir", str(obj), str(top)],
        log, BUILD_TIMEOUT, folder)
    if code == 0:
        more = timed([*make_args(obj, "Vjg_cov_runtime", jobs, False), "VM_GLOBAL_FAST=" + " ".join(RUNTIME),
                      *[f"{name}.o" for name in RUNTIME]], log, BUILD_TIMEOUT, folder, append=True)
        code, seconds, processor, peak = (more[0], seconds + more[1], processor + more[2],
                                          max(peak, more[3]))
    objects = {name: obj / f"{name}.o" for name in RUNTIME}
    if code != 0 or not all(o.exists() for o in objects.values()):
        raise StepError(f"build of the Verilator runtime failed (exit {code}), see {log}, "
                        f"which ends:\n{tail(log)}")
    objects["switches"] = switches(obj / "Vjg_cov_runtime_classes.mk")
    return objects, seconds, processor, peak


def switches(classes):
    """The make switches that set the runtime's compile flags."""
    found = re.findall(r"^(VM_\w+ = \d+)$", pathlib.Path(classes).read_text(), re.M)
    return sorted(s for s in found if not s.startswith("VM_PARALLEL_BUILDS"))


def listed(classes, variable):
    """Names of a list in a generated make file of classes."""
    if f"{variable} +=" not in classes:
        return []
    return re.findall(r"^\s+(\w+) \\$", classes.split(f"{variable} +=", 1)[1].split("\n\n")[0], re.M)


def split_testbench(obj, prefix):
    """Moves the files that hold only testbench processes from the fast groups to the slow ones."""
    classes_mk = obj / f"{prefix}_classes.mk"
    classes = classes_mk.read_text()
    fast = listed(classes, "VM_CLASSES_FAST")
    moved = []
    for group in fast:
        path = obj / f"{group}.cpp"
        lines = path.read_text().splitlines(keepends=True)
        keep = []
        for line in lines:
            match = re.match(r'#include "(\w+\.cpp)"', line)
            text = (obj / match.group(1)).read_text() if match else ""
            if "VlCoroutine" in text and not re.search(r"^void \w+___(eval|nba|act|ico)\w*\(", text, re.M):
                moved.append((len(text), line))
            else:
                keep.append(line)
        path.write_text("".join(keep))
    if not moved:
        return
    # two groups, balanced by size, so that they compile side by side
    groups = [[], []]
    for size, line in sorted(moved, reverse=True):
        min(groups, key=lambda g: sum(n for n, _ in g)).append((size, line))
    names = []
    for number, group in enumerate(groups):
        if group:
            names.append(f"{prefix}_vm_classes_Tb_{number}")
            (obj / f"{names[-1]}.cpp").write_text("".join(line for _, line in group))
    anchor = "VM_CLASSES_SLOW += \\\n"
    if anchor not in classes:
        raise StepError(f"{classes_mk} has no list of slow classes")
    classes_mk.write_text(classes.replace(anchor, anchor + "".join(f"  {n} \\\n" for n in names), 1))


def build(suite, folder, jobs, extra_files, runtime, optimise):
    obj = folder / "obj"
    obj.mkdir(parents=True, exist_ok=True)
    prefix = f"V{suite['top']}"
    cmd = ["verilator", *VERILATE_OPTIONS, "--output-groups", str(OUTPUT_GROUPS),
           "--top-module", suite["top"], "-Mdir", str(obj),
           *[f"-G{p}" for p in suite["params"]], *suite["files"],
           *extra_files, str(ROOT / "dv/common/jg_lz4_dpi.c"),
           *[str(ROOT / c) for c in suite["dpi"]]]
    log = folder / "build.log"
    code, seconds, processor, peak = timed(cmd, log, BUILD_TIMEOUT, folder)

    # The testbench's processes are coroutines, which take GCC several times longer at -O1 than
    # at -O0 and are a small share of the run time, so they are compiled at -O0 with the slow path.
    if code == 0 and optimise:
        split_testbench(obj, prefix)

    # link the shared runtime in place of the objects the generated make file would compile
    if code == 0:
        shared = runtime()
        needed = listed((obj / f"{prefix}_classes.mk").read_text(), "VM_GLOBAL_FAST")
        missing = [n for n in needed if n not in RUNTIME]
        if missing or not needed:
            raise StepError(f"build of {suite['name']}: runtime parts {missing or 'none'} "
                            "not in the shared runtime")
        if switches(obj / f"{prefix}_classes.mk") != shared["switches"]:
            raise StepError(f"build of {suite['name']}: its make switches differ from the shared runtime's")
        more = timed([*make_args(obj, prefix, jobs, optimise), "VM_GLOBAL_FAST=", "VM_GLOBAL_SLOW=",
                      "LOADLIBES=" + " ".join(str(shared[n]) for n in needed)],
                     log, BUILD_TIMEOUT, folder, append=True)
        code, seconds, processor, peak = (more[0], seconds + more[1], processor + more[2],
                                          max(peak, more[3]))
    binary = obj / prefix
    if code != 0 or not binary.exists():
        raise StepError(f"build of {suite['name']} failed (exit {code}), see {log}, which ends:\n{tail(log)}")
    return binary, seconds, processor, peak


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
            # hits are summed over every parameter set of a module, which Verilator names apart
            module = module.split("__")[0]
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
    # Fewer builds run side by side on few cores, because two top-level compiles at once take
    # several GB each.
    builders = max(1, min(3, (args.jobs + 1) // 2))
    optimised = args.optimise_suites.split()
    with concurrent.futures.ThreadPoolExecutor(max_workers=1) as single, \
            concurrent.futures.ThreadPoolExecutor(max_workers=builders) as pool, \
            concurrent.futures.ThreadPoolExecutor(max_workers=max(1, args.jobs)) as runners:
        shared = single.submit(build_runtime, build_root / "runtime", args.build_jobs)

        def runtime():
            objects, _, _, _ = shared.result()
            return objects

        pending = {pool.submit(build, suites[s], build_root / s, args.build_jobs,
                               [str(points_file)] if s in args.points_suites.split() else [],
                               runtime, s in optimised): s
                   for s in suites}
        pending[shared] = "runtime"
        runs = []
        for future in concurrent.futures.as_completed(pending):
            name = pending[future]
            try:
                binary, seconds, processor, peak = future.result()
            except StepError as exc:
                broken.append(str(exc))
                print(f"BUILD  {name:50} failed", flush=True)
                continue
            print(f"BUILD  {name:50} {seconds:6.1f}s {processor:6.1f}s {peak / 1048576:5.2f} GB",
                  flush=True)
            build_processor += processor
            if name == "runtime":
                continue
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
    parser.add_argument("--optimise-suites", default="top_full top_small",
                        help="suites whose design code is compiled at -O1, the rest at -O0")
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
