#!/usr/bin/env python3
import argparse
import hashlib
import re
import subprocess
import sys
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parent.parent

COLUMNS = ("id", "file", "line", "old", "new", "unit", "kind", "test")
TABLE_NOTE = ("# Deliberate test bugs, one line each, applied only to copies of the RTL by run.py.\n"
              "# Rows are appended by draw.py and leave only when they no longer build or their line is gone.\n")

SKIPPED_WORDS = {
    "module", "endmodule", "input", "output", "inout", "logic", "wire", "reg", "bit", "int",
    "localparam", "parameter", "typedef", "import", "package", "endpackage", "function",
    "endfunction", "task", "endtask", "begin", "end", "endcase", "default", "genvar", "for",
    "generate", "endgenerate", "always", "always_ff", "always_comb", "always_latch", "initial",
    "assert", "assume", "cover", "property", "endproperty", "sequence", "endsequence", "bind",
    "struct", "union", "enum", "return",
}

CONTROL_WORDS = re.compile(
    r"valid|ready|enable|_en\b|_en_|\ben_|state|stall|kill|flush|grant|req|sel|busy|free|issued|"
    r"credit|cancel|wake|clear|ack|done|hit|miss|replay|full|empty|count|ptr|head|tail|mask|age|older")


# FAULT OPERATORS
def swap_token(old, new):
    def apply(code):
        pattern = re.compile(r"(?<![=!<>])" + re.escape(old) + r"(?![=])")
        return pattern.sub(new, code, count=1) if pattern.search(code) else None
    return apply


def spaced(old, new):
    def apply(code):
        token = f" {old} "
        return code.replace(token, f" {new} ", 1) if token in code else None
    return apply


OPERAND = r"!?~?[A-Za-z_][\w.]*(?:\[[^\]]*\])*"


def drop_and_term(code):
    match = re.search(r"\s*&&\s*" + OPERAND, code)
    if not match:
        return None
    end = match.end()
    # A call drops with its arguments
    if code[end:end + 1] == "(":
        depth = 0
        for position in range(end, len(code)):
            depth += {"(": 1, ")": -1}.get(code[position], 0)
            if depth == 0:
                end = position + 1
                break
        else:
            return None
    return code[:match.start()] + code[end:]


def plus_one_to_zero(code):
    match = re.search(r"\+\s*(\d*'[bdh]|)1\b", code)
    if not match:
        return None
    return code[:match.end() - 1] + "0" + code[match.end():]


def swap_select_arms(code):
    match = re.search(r"\?\s*([^?:;()]+?)\s*:\s*([^?:;()]+?)\s*;", code)
    if not match:
        return None
    return code[:match.start()] + f"? {match.group(2)} : {match.group(1)};" + code[match.end():]


def invert_condition(code):
    match = re.search(r"\bif\s*\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                inner = code[match.end():index]
                return code[:match.end()] + f"!({inner})" + code[index:]
    return None


def flip_constant(code):
    match = re.search(r"1'b[01]|'[01]\b", code)
    if not match:
        return None
    text = match.group(0)
    flipped = text[:-1] + ("1" if text[-1] == "0" else "0")
    return code[:match.start()] + flipped + code[match.end():]


OPERATORS = (
    ("eq_to_ne", swap_token("==", "!=")),
    ("invert_condition", invert_condition),
    ("and_to_or", spaced("&", "|")),
    ("plus_one_to_zero", plus_one_to_zero),
    ("swap_select_arms", swap_select_arms),
    ("drop_and_term", drop_and_term),
    ("flip_constant", flip_constant),
    ("ne_to_eq", swap_token("!=", "==")),
    ("or_to_and", spaced("|", "&")),
    ("logic_and_to_or", spaced("&&", "||")),
    ("logic_or_to_and", spaced("||", "&&")),
    ("add_to_sub", spaced("+", "-")),
    ("sub_to_add", spaced("-", "+")),
    ("lt_to_ge", spaced("<", ">=")),
    ("xor_to_and", spaced("^", "&")),
)


def split_comment(text):
    position = text.find("//")
    return (text, "") if position < 0 else (text[:position], text[position:])


def mutate(text, start):
    code, comment = split_comment(text)
    for step in range(len(OPERATORS)):
        name, apply = OPERATORS[(start + step) % len(OPERATORS)]
        result = apply(code)
        if result is not None and result != code:
            return name, result + comment
    return None, None


# LINE POOLS
CONSTANT_ASSIGNMENT = re.compile(r"[\w.\[\]: +-]+<?=\s*(\d*'[bdh]?[01]+|'[01]|[01])\s*;")


# A line that tests the reset is left out, because inverting it only gives a
# design that never leaves reset. So is a plain constant assignment, which is
# nearly always a reset value or a default that a later line overrides.
def candidate(text):
    code = split_comment(text)[0].strip()
    if not code or "\t" in text or code.startswith(("`", "/*", "*", "}", ")", ".")):
        return False
    body = re.sub(r"^(end\s+)?(else\s+)?", "", code)
    first = re.match(r"\w*", body).group(0)
    if not body or first in SKIPPED_WORDS or re.search(r"\brst_n\b|\$", code):
        return False
    if CONSTANT_ASSIGNMENT.fullmatch(body):
        return False
    return mutate(code, 0)[0] is not None


def kind_of(text):
    code = re.sub(r"^end\s+", "", split_comment(text)[0].strip())
    if re.match(r"(else\s+)?if\b|(unique\s+|priority\s+)?case[zx]?\b", code) or "?" in code:
        return "control"
    return "control" if CONTROL_WORDS.search(code) else "data"


def random_source(seed_text, salt, path):
    # Stretch the committed seed into a byte stream for shuf. The salt makes a
    # later draw differ from the earlier ones with the same seed.
    stream = bytearray()
    counter = 0
    while len(stream) < 1 << 20:
        stream += hashlib.sha256(f"{seed_text}:{salt}:{counter}".encode()).digest()
        counter += 1
    path.write_bytes(bytes(stream))


def shuffle(entries, count, source, work, name):
    pool = work / f"{name}.pool"
    pool.write_text("".join(f"{entry}\n" for entry in entries))
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}", str(pool)],
                            check=True, capture_output=True, text=True)
    return result.stdout.splitlines()


# TABLE
def read_table(path):
    rows = []
    if not path.exists():
        return rows
    for text in path.read_text().splitlines():
        if not text or text.startswith("#") or text.startswith("id\t"):
            continue
        fields = text.split("\t")
        if len(fields) != len(COLUMNS):
            sys.exit(f"error: {path}: cannot parse '{text}'")
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_unit_tests(path):
    tests = {}
    if path.is_file():
        for text in path.read_text().splitlines():
            words = text.split()
            if len(words) == 2 and not words[0].startswith("#"):
                tests.setdefault(words[0], f"{words[0]} {words[1]} unit")
    return tests


def main():
    parser = argparse.ArgumentParser(
        description="Draw RTL lines for mutants with shuf and append them to the table.")
    parser.add_argument("sources", nargs="+", metavar="UNIT:FILE",
                        help="a unit name and one of its RTL files, relative to the repository root")
    parser.add_argument("--count", type=int, required=True, help="rows to add, half control and half data")
    parser.add_argument("--test", action="append", default=[], metavar="UNIT=TEST SEED BUILD",
                        help="the run meant to catch the unit's mutants; the unit testbench by default")
    parser.add_argument("--table", type=Path, default=HERE / "table.tsv")
    parser.add_argument("--seed", type=Path, default=HERE / "seed")
    parser.add_argument("--match", metavar="REGEX",
                        help="draw only lines whose code matches, such as the lines of one feature")
    args = parser.parse_args()
    match = re.compile(args.match) if args.match else None

    unit_tests = read_unit_tests(ROOT / "dv" / "tests" / "unitlist")
    for entry in args.test:
        unit, _, test = entry.partition("=")
        if len(test.split()) != 3:
            sys.exit(f"error: --test {entry}: expected UNIT=TEST SEED BUILD")
        unit_tests[unit] = " ".join(test.split())

    rows = read_table(args.table)
    drawn = {(row["file"], " ".join(row["old"].split())) for row in rows}

    pools = {"control": [], "data": []}
    units = {}
    for source in args.sources:
        unit, _, name = source.partition(":")
        if not name or not (ROOT / name).is_file():
            sys.exit(f"error: {source}: expected UNIT:FILE with an existing file")
        if unit not in unit_tests:
            sys.exit(f"error: unit {unit} has no test; give --test {unit}=TEST SEED BUILD")
        for number, text in enumerate((ROOT / name).read_text().splitlines(), start=1):
            if match and not match.search(split_comment(text)[0]):
                continue
            if candidate(text) and (name, " ".join(text.split())) not in drawn:
                pools[kind_of(text)].append(f"{name}:{number}")
                units[name] = unit

    work = ROOT / "build" / "mutants" / "draw"
    work.mkdir(parents=True, exist_ok=True)
    source = work / "random"
    random_source(args.seed.read_text().strip(), len(rows), source)

    shares = {"control": (args.count + 1) // 2, "data": args.count // 2}
    picks = []
    for kind, share in shares.items():
        if len(pools[kind]) < share:
            sys.exit(f"error: only {len(pools[kind])} {kind} lines to draw {share} from")
        picks += [(kind, entry) for entry in shuffle(pools[kind], share, source, work, kind)]

    # Rows that left keep their ids, so an id is never given twice
    left = re.findall(r"^# m(\d+) left", args.table.read_text(), re.M) if args.table.exists() else []
    next_id = max([int(row["id"][1:]) for row in rows] + [int(number) for number in left],
                  default=0) + 1
    added = []
    for kind, entry in picks:
        name, _, number = entry.rpartition(":")
        text = (ROOT / name).read_text().splitlines()[int(number) - 1].strip()
        operator, new = mutate(text, next_id)
        added.append((f"m{next_id:03d}", name, number, text, new.strip(), units[name], kind,
                      unit_tests[units[name]]))
        print(f"m{next_id:03d} {kind:<7} {operator:<18} {name}:{number}")
        next_id += 1

    fresh = not args.table.exists()
    with open(args.table, "a") as handle:
        if fresh:
            handle.write(TABLE_NOTE + "\t".join(COLUMNS) + "\n")
        for row in added:
            handle.write("\t".join(row) + "\n")
    print(f"{len(added)} rows added to {args.table}")


if __name__ == "__main__":
    main()
