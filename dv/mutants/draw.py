#!/usr/bin/env python3
"""Draws RTL lines for planted test bugs and appends them to the mutant table.

Lines are drawn with shuf from a fixed random source, half from control logic and half
from datapath logic, and each drawn line gets the first operator of the fixed list that
applies to it. Rows already in the table are kept, so later draws only add rows.
"""
import argparse
import hashlib
import pathlib
import tempfile
import re
import subprocess

# fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("lt-to-le", r"(?<![<=!])<(?![<=])", "<="),
    ("ge-to-gt", r">=", ">"),
    ("plus-to-minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus-to-plus", r"(?<=\s)-(?=\s)", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("bitand-to-bitor", r"(?<=\s)&(?=\s)", "|"),
    ("bitor-to-bitand", r"(?<=\s)\|(?=\s)", "&"),
]
CONTROL = re.compile(r"\b(state|valid|ready|busy|dirty|claim|hold|pending|done|grant|gnt|stall|hit|full|empty|count)\w*", re.I)
SKIP = re.compile(r"^\s*(//|`|assert|a_\w+\s*:|assume|cover|import|module|endmodule|parameter|localparam|input|output|logic|typedef)")


def candidates(root, units):
    rows = []
    for unit in units:
        for path in sorted((root / "rtl" / unit).glob("*.sv")):
            inside_checks = False
            for number, text in enumerate(path.read_text().splitlines(), 1):
                if text.strip().startswith("`ifndef SYNTHESIS"):
                    inside_checks = True
                if text.strip().startswith("`endif"):
                    inside_checks = False
                if inside_checks or SKIP.match(text) or not text.strip():
                    continue
                for name, pattern, replacement in OPERATORS:
                    if re.search(pattern, text):
                        kind = "control" if CONTROL.search(text) else "data"
                        new = re.sub(pattern, replacement, text, count=1)
                        rows.append((kind, str(path.relative_to(root)), number, name, text, new))
                        break
    return rows


def random_source(seed, path):
    # shuf reads its randomness from this file, so the same seed draws the same lines
    stream = b"".join(hashlib.sha256(f"{seed}:{i}".encode()).digest() for i in range(4096))
    path.write_bytes(stream)


def shuf(lines, count, source):
    proc = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                          input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in proc.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="1")
    parser.add_argument("--units", nargs="+", required=True)
    args = parser.parse_args()
    root = pathlib.Path(args.root)
    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    taken = {tuple(line.split("\t")[1:3]) for line in existing[1:]}
    rows = [r for r in candidates(root, args.units) if (r[1], str(r[2])) not in taken]
    keys = [f"{r[1]}:{r[2]}" for r in rows]
    by_key = dict(zip(keys, rows))
    picked = []
    with tempfile.TemporaryDirectory() as tmp:
        source = pathlib.Path(tmp) / "random"
        random_source(args.seed, source)
        for kind in ("control", "data"):
            pool = [k for k in keys if by_key[k][0] == kind]
            picked += shuf(pool, args.count // 2, source)
    start = max((int(line.split("\t")[0][1:]) for line in existing[1:]), default=0)
    lines = existing or ["id\tfile\tline\tkind\toperator\told\tnew\ttest"]
    for offset, key in enumerate(picked, 1):
        kind, path, number, name, old, new = by_key[key]
        lines.append(f"M{start + offset:02d}\t{path}\t{number}\t{kind}\t{name}\t{old.strip()}\t{new.strip()}\t-")
    table.write_text("\n".join(lines) + "\n")
    print(f"{len(picked)} rows added to {table}")


if __name__ == "__main__":
    main()
