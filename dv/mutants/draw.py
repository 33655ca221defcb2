#!/usr/bin/env python3
"""Draw mutant lines from the RTL and append them to the mutant table.

Rows already in the table are kept as they are; a later draw only adds rows.
"""
import argparse
import os
import re
import subprocess
import sys

# fault operators, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="),
    ("!=", "=="),
    ("&&", "||"),
    ("||", "&&"),
    (">=", ">"),
    ("<=", "<"),
    (" < ", " <= "),
    (" > ", " >= "),
    ("1'b1", "1'b0"),
    ("1'b0", "1'b1"),
    (" + 1", " + 2"),
    (" - 1", " - 2"),
    ("!", ""),
    ("~", ""),
    (" & ", " | "),
    (" | ", " & "),
    (" ^ ", " | "),
]

CONTROL = re.compile(r"\b(if|case|valid|ready|state|issue|full|empty|block|mode|busy|idle|pending)\b|==|!=|&&|\|\|")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|\$|import|module|endmodule|parameter|localparam|typedef|input|output|"
                  r"logic\s*\[.*\]\s*\w+\s*;|logic\s+\w+\s*;|end|begin|else\s*$|default)")


def candidate_lines(files):
    control, data = [], []
    for path in files:
        with open(path, encoding="utf-8") as handle:
            in_props = False
            for number, text in enumerate(handle, 1):
                stripped = text.strip()
                if re.match(r"^\s*(property|sequence)\b", text) or "assert property" in text:
                    in_props = True
                if in_props:
                    if re.match(r"^\s*(endproperty|endsequence)\b", text) or stripped.endswith(");"):
                        in_props = False
                    continue
                if not stripped or SKIP.match(text):
                    continue
                if mutate(text) is None:
                    continue
                row = (path, number, text.rstrip("\n"))
                (control if CONTROL.search(text) else data).append(row)
    return control, data


def shuf(rows, count, seed):
    if not rows:
        return []
    listing = "\n".join(f"{index}" for index in range(len(rows))) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 100000"], capture_output=True, check=True).stdout
    with open(".shuf_source", "wb") as handle:
        handle.write(source)
    picked = subprocess.run(["shuf", "-n", str(count), "--random-source=.shuf_source"], input=listing,
                            capture_output=True, text=True, check=True).stdout.split()
    os.remove(".shuf_source")
    return [rows[int(index)] for index in picked]


NONBLOCKING = re.compile(r"^(\s*[\w.\[\]:+ -]+?\s*<=\s*)(.*)$")


def mutate(text):
    """Return the mutated line, or None. The target of a nonblocking assignment is never mutated."""
    head, body = "", text
    match = NONBLOCKING.match(text)
    if match and "(" not in match.group(1):
        head, body = match.group(1), match.group(2)
    for old, new in OPERATORS:
        if old in body:
            return head + body.replace(old, new, 1)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", required=True)
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", default="thb")
    parser.add_argument("--control", type=int, default=None, help="rows in control logic, half by default")
    parser.add_argument("--test-map", required=True, help="file: rtl file prefix and the test that exercises it")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    test_map = []
    with open(args.test_map, encoding="utf-8") as handle:
        for line in handle:
            if line.strip() and not line.startswith("#"):
                prefix, test = line.split(None, 1)
                test_map.append((prefix, test.strip()))

    existing = set()
    next_id = 1
    if os.path.exists(args.table):
        with open(args.table, encoding="utf-8") as handle:
            for line in handle:
                if line.startswith("m"):
                    fields = line.rstrip("\n").split("\t")
                    existing.add((fields[1], fields[4]))
                    next_id = max(next_id, int(fields[0][1:]) + 1)

    control, data = candidate_lines(args.files)
    # rows are matched by text, since their lines move with later edits
    control = [row for row in control if (row[0], row[2].strip()) not in existing]
    data = [row for row in data if (row[0], row[2].strip()) not in existing]
    half = args.count // 2 if args.control is None else args.control
    drawn = [(row, "control") for row in shuf(control, half, args.seed)]
    drawn += [(row, "data") for row in shuf(data, args.count - half, args.seed)]

    new_table = not os.path.exists(args.table)
    with open(args.table, "a", encoding="utf-8") as handle:
        if new_table:
            handle.write("# deliberate test bugs: each row is applied to a copy of the RTL, never to the product\n")
            handle.write("# id\tfile\tline\tkind\told\tnew\ttest\n")
        for (path, number, text), kind in drawn:
            mutated = mutate(text)
            test = next((name for prefix, name in test_map if os.path.basename(path).startswith(prefix)), None)
            if test is None:
                sys.exit(f"no test for {path}")
            handle.write(f"m{next_id:02d}\t{path}\t{number}\t{kind}\t{text.strip()}\t{mutated.strip()}\t{test}\n")
            next_id += 1


if __name__ == "__main__":
    main()
