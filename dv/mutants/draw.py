#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to the mutant table."""

import argparse
import hashlib
import os
import re
import subprocess
import sys
import tempfile

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
SHARES = os.path.join(ROOT, "dv", "mutants", "shares.tsv")
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "waiver"]
MACRO_MODULE = re.compile(r"^\s*module\s+fake(ram7?|regfile)_[0-9]+x[0-9]+\b", re.M)

# FAULT OPERATORS
# Binary operators must stand between spaces, as the formatter writes them,
# which keeps "<" apart from "<=" and "-" apart from a sign.
INCREMENT = re.compile(r"(?<=\s)\+ (1'[bdh]1|1)(?![0-9'.])")


def replace_increment(match):
    return "+ 2'd2" if "'" in match.group(1) else "+ 2"


OPERATORS = [
    ("==", re.compile(r"(?<=\s)==(?=\s)"), "!="),
    ("!=", re.compile(r"(?<=\s)!=(?=\s)"), "=="),
    ("&&", re.compile(r"(?<=\s)&&(?=\s)"), "||"),
    ("||", re.compile(r"(?<=\s)\|\|(?=\s)"), "&&"),
    ("<", re.compile(r"(?<=\s)<(?=\s)"), "<="),
    (">", re.compile(r"(?<=\s)>(?=\s)"), ">="),
    (">=", re.compile(r"(?<=\s)>=(?=\s)"), ">"),
    ("+ 1", INCREMENT, replace_increment),
    ("+", re.compile(r"(?<=\s)\+(?=\s)"), "-"),
    ("-", re.compile(r"(?<=\s)-(?=\s)"), "+"),
    ("1'b1", re.compile(r"(?<![0-9'])1'b1\b"), "1'b0"),
    ("1'b0", re.compile(r"(?<![0-9'])1'b0\b"), "1'b1"),
    ("~", re.compile(r"~(?=[A-Za-z_(])"), ""),
    ("!", re.compile(r"!(?=[A-Za-z_(])"), ""),
    ("if", None, None),
]

SKIP = re.compile(
    r"^(//|/\*|\*|`|\$|import\b|package\b|endpackage\b|module\b|endmodule\b|input\b|output\b|"
    r"inout\b|parameter\b|localparam\b|typedef\b|logic\b|wire\b|reg\b|bit\b|int\b|integer\b|"
    r"genvar\b|function\b|endfunction\b|task\b|endtask\b|assert\b|assume\b|cover\b|property\b|"
    r"endproperty\b|sequence\b|endsequence\b|for\s*\()"
)
CONTROL = re.compile(
    r"\b(if|case|unique|priority)\b|&&|\|\||!(?!=)|valid|ready|fire|state|enable|_en\b|count|"
    r"cnt|ptr|pointer|full|empty|done|start|busy|last|first|stall|flush|push|pop|load|free|hold|"
    r"accept|commit|drop|strobe|req|ack|grant|wrap|next|err|overflow|overrun|irq"
)


def invert_condition(code):
    """Return code with the first if-condition inverted, or None."""
    match = re.search(r"\bif \(", code)
    if not match:
        return None
    start = match.end() - 1
    depth = 0
    for index in range(start, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                condition = code[start + 1:index]
                return code[:start] + "(!(" + condition + "))" + code[index + 1:]
    return None


def apply_operator(operator, code):
    name, pattern, replacement = operator
    if name == "if":
        return invert_condition(code)
    new, count = pattern.subn(replacement, code, count=1)
    return new if count else None


def split_comment(text):
    position = text.find("//")
    return (text, "") if position < 0 else (text[:position].rstrip(), text[position:])


# TABLE AND SHARES
def read_table():
    rows = []
    with open(TABLE) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if not line or line.startswith("#") or line.startswith("id\t"):
                continue
            fields = line.split("\t")
            fields += [""] * (len(COLUMNS) - len(fields))
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_share(unit):
    with open(SHARES) as handle:
        for line in handle:
            fields = line.split()
            if fields and fields[0] == unit:
                return int(fields[1])
    sys.exit(f"draw: unit {unit} has no share in {SHARES}")


def test_registered(test):
    listed = subprocess.run(["make", "-s", "--no-print-directory", "-C", ROOT, "list"],
                            capture_output=True, text=True, check=False).stdout.split()
    return test in listed


# CANDIDATE LINES
def unit_files(unit, list_path=None):
    if list_path is None:
        list_path = os.path.join(ROOT, "rtl", unit, "common.f" if unit == "common" else "rtl.f")
    if not os.path.exists(list_path):
        sys.exit(f"draw: no file list {os.path.relpath(list_path, ROOT)}")
    files = []
    with open(list_path) as handle:
        for line in handle:
            word = line.split("//")[0].split("#")[0].strip()
            # A nested list of the same unit is followed.
            if word.startswith("-f ") and word[3:].strip().startswith(f"rtl/{unit}/"):
                files += unit_files(unit, os.path.join(ROOT, word[3:].strip()))
                continue
            if not word or word.startswith(("-", "+")):
                continue
            if not word.startswith(f"rtl/{unit}/") or word.endswith("_chk.sv"):
                continue
            with open(os.path.join(ROOT, word)) as source:
                if MACRO_MODULE.search(source.read()):
                    continue
            files.append(word)
    return files


def candidate_lines(files):
    candidates = []
    for path in files:
        in_comment = False
        in_enum = False
        simulation_only = 0
        with open(os.path.join(ROOT, path)) as handle:
            for number, text in enumerate(handle, start=1):
                stripped = text.strip()
                if in_comment:
                    in_comment = "*/" not in stripped
                    continue
                if stripped.startswith("/*") and "*/" not in stripped:
                    in_comment = True
                    continue
                # Enum members carry their codes, and a changed code only
                # collides with another at compile time.
                if in_enum:
                    in_enum = "}" not in stripped
                    continue
                if re.search(r"\benum\b", stripped) and "}" not in stripped:
                    in_enum = True
                    continue
                if re.match(r"`ifndef\s+SYNTHESIS|//\s*(synopsys|pragma)\s+translate_off", stripped):
                    simulation_only += 1
                    continue
                if simulation_only and re.match(r"`endif|//\s*(synopsys|pragma)\s+translate_on", stripped):
                    simulation_only -= 1
                    continue
                if simulation_only or not stripped or SKIP.match(stripped):
                    continue
                if '"' in stripped or "\t" in stripped or "rst_n" in stripped:
                    continue
                code, _ = split_comment(stripped)
                if any(apply_operator(operator, code) for operator in OPERATORS):
                    candidates.append((path, number, stripped))
    return candidates


def random_stream(seed, size):
    """Bytes for shuf --random-source: SHA-256 in counter mode from the seed."""
    blocks = []
    for counter in range((size + 31) // 32):
        blocks.append(hashlib.sha256(f"{seed}:{counter}".encode()).digest())
    return b"".join(blocks)[:size]


def shuffled(candidates, seed):
    with tempfile.TemporaryDirectory() as folder:
        listing = os.path.join(folder, "candidates.txt")
        stream = os.path.join(folder, "stream.bin")
        with open(listing, "w") as handle:
            for index in range(len(candidates)):
                handle.write(f"{index}\n")
        with open(stream, "wb") as handle:
            handle.write(random_stream(seed, 1 << 20))
        result = subprocess.run(
            ["shuf", f"--random-source={stream}", listing],
            check=True, capture_output=True, text=True)
    return [candidates[int(word)] for word in result.stdout.split()]


def test_for(pattern, path):
    name = os.path.basename(path)
    name = name[len("pyr_"):] if name.startswith("pyr_") else name
    return pattern.replace("{name}", os.path.splitext(name)[0])


def classify(code):
    return "control" if CONTROL.search(code.lower()) else "datapath"


def choose_fault(path, number, stripped):
    code, comment = split_comment(stripped)
    usable = [operator for operator in OPERATORS if apply_operator(operator, code)]
    digest = int(hashlib.sha256(f"{path}:{number}:{stripped}".encode()).hexdigest(), 16)
    new_code = apply_operator(usable[digest % len(usable)], code)
    return new_code + ((" " + comment) if comment else "")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("unit")
    parser.add_argument("test", help="test that must catch the unit's mutants; {name} stands for "
                        "the file name without pyr_ and .sv (common_{name} gives common_fifo)")
    parser.add_argument("--count", type=int, help="rows to add (default: the unit's share less its rows)")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, leave the table")
    args = parser.parse_args()

    rows = read_table()
    unit_rows = [row for row in rows if row["unit"] == args.unit]
    count = args.count if args.count is not None else read_share(args.unit) - len(unit_rows)
    if count <= 0:
        print(f"draw: {args.unit} already has {len(unit_rows)} rows")
        return

    taken = {(row["file"], row["old"]) for row in rows}
    candidates = [item for item in candidate_lines(unit_files(args.unit))
                  if (item[0], item[2]) not in taken]
    order = shuffled(candidates, f"pyrolusite-mutants-{args.unit}")

    # Aim at half of the whole table in control logic.
    control_rows = sum(row["class"] == "control" for row in rows)
    want_control = min(count, max(0, (len(rows) + count) // 2 - control_rows))
    want = {"control": want_control, "datapath": count - want_control}
    picked, spare = [], []
    for item in order:
        kind = classify(split_comment(item[2])[0])
        if want[kind] > 0:
            want[kind] -= 1
            picked.append((item, kind))
        else:
            spare.append((item, kind))
        if len(picked) == count:
            break
    while len(picked) < count and spare:
        picked.append(spare.pop(0))
    if len(picked) < count:
        print(f"draw: only {len(picked)} candidate lines in {args.unit}", file=sys.stderr)

    tests = {path: test_for(args.test, path) for (path, _, _), _ in picked}
    for test in sorted(set(tests.values())):
        if not test_registered(test):
            sys.exit(f"draw: test {test} is not registered in any dv makefile")

    next_id = 1 + max([int(row["id"][1:]) for row in rows if row["id"][1:].isdigit()] or [0])
    new_rows = []
    for (path, number, stripped), kind in sorted(picked, key=lambda entry: entry[0][:2]):
        new_rows.append([f"M{next_id:02d}", args.unit, path, str(number), kind, stripped,
                         choose_fault(path, number, stripped), tests[path], ""])
        next_id += 1
    for row in new_rows:
        print("\t".join(row))
    if not args.dry_run:
        with open(TABLE, "a") as handle:
            for row in new_rows:
                handle.write("\t".join(row) + "\n")


if __name__ == "__main__":
    main()
