#!/usr/bin/env python3
"""Draw mutant lines with shuf and append them to the mutant table.

Usage: mutants_draw.py COUNT SEED [--control N] FILE...

Half of the rows (or N of them) are drawn from control lines and the rest
from data lines, across all the files given. Each drawn line gets the first operator of its class
that applies to it, and the unit test of its folder.
"""
import re
import subprocess
import sys

TABLE = "dv/mutants/table.tsv"
UNIT_TEST = {
    "ingress": "ingress",
    "splicer": "splicer",
    "alloc": "slot_alloc",
    "memif": "mem_if",
    "window": "window",
    "sched": "sched",
    "builder": "builder",
    "rxparse": "rx_parser",
    "ctrl": "ctrl",
    "timer": "timer_wheel",
    "loss": "loss_monitor",
    "arp": "arp",
}

CONTROL = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("negate_if", r"\bif \(", "if (!"),
    ("true_to_false", r"1'b1", "1'b0"),
    ("false_to_true", r"1'b0", "1'b1"),
]
DATA = [
    ("plus_to_minus", r"(?<=[\w)\]]) \+ (?=[\w(])", " - "),
    ("minus_to_plus", r"(?<=[\w)\]]) - (?=[\w(])", " + "),
    ("bitand_to_bitor", r"(?<=[\w)\]]) & (?=[\w(~])", " | "),
    ("bitor_to_bitand", r"(?<=[\w)\]]) \| (?=[\w(~])", " & "),
    ("xor_to_or", r" \^ ", " | "),
    ("drop_invert", r"~(?=[\w(])", ""),
    ("shift_left_to_right", r" << ", " >> "),
    ("zero_to_one", r"'d0\b", "'d1"),
]
CONTROL_LINE = re.compile(r"\bif \(|\?|\bcase\b|(valid|ready|enable|_we|state)\w*\s*(=|<=)")


def mutable(line):
    stripped = line.strip()
    if not stripped or stripped.startswith("//") or stripped.startswith("`"):
        return False
    # loop headers and replication widths give faults that do not build or
    # cannot change behaviour
    if "for (" in stripped or "{(" in stripped:
        return False
    return not re.match(r"(localparam|parameter|input|output|wire|reg|module|end|begin)\b", stripped)


def operator_for(line, operators):
    code = line.split("//")[0]
    for name, pattern, replacement in operators:
        if re.search(pattern, code):
            new = code.replace(code, re.sub(pattern, replacement, code, count=1))
            return name, line.replace(code, new, 1)
    return None


def candidates(files, control):
    rows = []
    for path in files:
        with open(path) as handle:
            for number, line in enumerate(handle, 1):
                line = line.rstrip("\n")
                if not mutable(line) or bool(CONTROL_LINE.search(line)) != control:
                    continue
                found = operator_for(line, CONTROL if control else DATA)
                if found:
                    rows.append((path, number, found[0], line, found[1]))
    return rows


def draw(rows, count, seed):
    listing = "\n".join(str(index) for index in range(len(rows))) + "\n"
    source = f"<(yes {seed})"
    chosen = subprocess.run(
        ["bash", "-c", f"shuf -n {count} --random-source={source}"],
        input=listing, capture_output=True, text=True, check=True,
    ).stdout.split()
    return [rows[int(index)] for index in chosen]


def main():
    count, seed, files = int(sys.argv[1]), sys.argv[2], sys.argv[3:]
    control_count = (count + 1) // 2
    if files[:1] == ["--control"]:
        control_count, files = int(files[1]), files[2:]
    try:
        with open(TABLE) as handle:
            existing = [line for line in handle if line.strip() and not line.startswith("#")]
    except FileNotFoundError:
        existing = []
    # Ids are never reused, so a new row follows the highest id ever drawn.
    next_id = max([int(line.split()[0][1:]) for line in existing] + [0]) + 1
    picked = [(row, "control") for row in draw(candidates(files, True), control_count, seed)]
    picked += [(row, "data") for row in draw(candidates(files, False), count - control_count, seed)]
    with open(TABLE, "a") as handle:
        if not existing:
            handle.write("# Deliberate test bugs: each row is one planted fault, applied to a copy\n")
            handle.write("# of the tree by scripts/run_mutants.sh, never to the product.\n")
            handle.write("# id\tfile\tline\tkind\toperator\ttest\told\tnew\n")
        for (path, number, operator, old, new), kind in picked:
            test = UNIT_TEST[path.split("/")[1]]
            handle.write(f"m{next_id:02d}\t{path}\t{number}\t{kind}\t{operator}\t{test}\t{old.strip()}\t{new.strip()}\n")
            next_id += 1


if __name__ == "__main__":
    main()
