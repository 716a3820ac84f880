#!/usr/bin/env python3
"""Draw RTL lines with shuf and append one mutant a line to the mutant table."""

import argparse
import hashlib
import pathlib
import random
import re
import subprocess
import sys

HEADER = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

NOT_MUTABLE = re.compile(
    r"^\s*(module|endmodule|input|output|inout|logic|wire|reg|bit|byte|int|integer|longint|"
    r"localparam|parameter|typedef|import|package|endpackage|function|endfunction|task|endtask|"
    r"genvar|for|return|assert|assume|cover|property|`)\b")
CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(")
ASSIGNMENT = re.compile(
    r"^(?P<lhs>\s*(?:assign\s+)?[A-Za-z_{][\w.\[\]:+\-,{}\s']*?)\s*"
    r"(?P<op><=|\|=|&=|\^=|\+=|-=|=)(?!=)\s*(?P<rhs>.+?);\s*$")
CONTROL_NAME = re.compile(
    r"valid|ready|enable|state|count|pointer|full|empty|select|grant|request|busy|"
    r"stall|last|start|done|hit|drop|error|pending|row|address|index|_en\b")
BOOLEAN = re.compile(r"==|!=|&&|\|\||(?<![<>])[<>]=?(?![<>])")


def strip_comment(text):
    return text.split("//", 1)[0].rstrip()


def segment(text):
    """Return (start, end, kind) of the part of a line that may be mutated, or None."""
    if NOT_MUTABLE.match(text) or "$" in text:
        return None
    if CONDITION.match(text):
        if re.search(r"begin\s*:", text):
            return None
        start = text.index("(")
        depth = 0
        for position in range(start, len(text)):
            depth += {"(": 1, ")": -1}.get(text[position], 0)
            if depth == 0:
                return start + 1, position, "control"
        return None
    match = ASSIGNMENT.match(text)
    if match:
        lhs = match.group("lhs")
        name = re.match(r"\s*(?:assign\s+)?([\w.]*)", lhs).group(1)
        control = CONTROL_NAME.search(name) or BOOLEAN.search(match.group("rhs"))
        kind = "data" if "data" in name or not control else "control"
        return match.start("rhs"), match.end("rhs"), kind
    return None


def outside_brackets(text, position):
    return text[:position].count("[") == text[:position].count("]")


def operator_mutants(part):
    """Apply each operator of the fixed list at each place it fits."""
    rules = [
        (r"==", "!="), (r"!=", "=="),
        (r"&&", "||"), (r"\|\|", "&&"),
        (r"(?<![&|])&(?![&|=])", "|"), (r"(?<![&|])\|(?![&|=])", "&"),
        (r"(?<!~)\^(?!=)", "|"),
        (r"(?<![+'])\+(?![+:=])", "-"), (r"(?<![-'])-(?![-:>=])", "+"),
        (r"(?<![<>=!])<(?![<=])", "<="), (r"(?<![<>=!-])>(?![>=])", ">="),
        (r"<=", "<"), (r">=", ">"),
        (r"!(?!=)", ""), (r"~(?!\^)", ""),
    ]
    found = []
    for pattern, replacement in rules:
        for match in re.finditer(pattern, part):
            if outside_brackets(part, match.start()):
                found.append(part[:match.start()] + replacement + part[match.end():])
    return found


def constant_mutants(part):
    """Move each constant by one, or flip a fill literal."""
    found = []
    for match in re.finditer(r"(\d+)'([bdh])([0-9a-fA-F_]+)|'([01])\b|(?<!['\w])(\d+)(?![\w'])", part):
        if not outside_brackets(part, match.start()):
            continue
        if match.group(1):
            width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
            value = int(digits, {"b": 2, "d": 10, "h": 16}[base])
            value = value + 1 if value + 1 < (1 << width) else value - 1
            text = f"{width}'{base}" + format(value, {"b": "b", "d": "d", "h": "x"}[base])
        elif match.group(4):
            text = "'1" if match.group(4) == "0" else "'0"
        else:
            text = str(int(match.group(5)) + 1)
        found.append(part[:match.start()] + text + part[match.end():])
    return found


def structural_mutants(part, kind, is_condition):
    found = []
    if is_condition:
        found.append(f"!({part})")
        found.append("1'b1")
    ternary = re.fullmatch(r"(?P<test>[^?:]+)\?(?P<yes>[^?:]+):(?P<no>[^?:]+)", part)
    if ternary:
        found.append(f"{ternary.group('test')}? {ternary.group('no').strip()} : "
                     f"{ternary.group('yes').strip()}")
    return found


def mutants_of(text):
    code = strip_comment(text)
    span = segment(code)
    if span is None:
        return None, []
    start, end, kind = span
    part = code[start:end]
    is_condition = bool(CONDITION.match(code))
    options = operator_mutants(part) + constant_mutants(part)
    options += structural_mutants(part, kind, is_condition)
    lines = [(code[:start] + option + code[end:]).strip() for option in options]
    return kind, [line for line in dict.fromkeys(lines) if line != code.strip()]


def shuf(items, count, source):
    if count == 0 or not items:
        return []
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(items) + "\n", capture_output=True, text=True,
                            check=True)
    return result.stdout.split()


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", required=True, help="folder under rtl/")
    parser.add_argument("--test", required=True, help="test from dv/tests.list that catches them")
    parser.add_argument("--control", type=int, default=0)
    parser.add_argument("--data", type=int, default=0)
    parser.add_argument("--files", nargs="*", help="limit the draw to these files")
    parser.add_argument("--seed", help="text that fixes the random source (default: the unit)")
    parser.add_argument("--table", type=pathlib.Path, default=pathlib.Path("dv/mutants/mutants.tsv"))
    parser.add_argument("--source", type=pathlib.Path,
                        default=pathlib.Path("build/mutants/random_source"))
    args = parser.parse_args()

    # Read the table; drawn lines are never drawn again
    rows = [line.split("\t") for line in args.table.read_text().splitlines() if line]
    if not rows or rows[0] != HEADER:
        sys.exit(f"{args.table}: first line must be the header")
    taken = {(row[2], row[3]) for row in rows[1:]}
    next_id = 1 + max([int(row[0][1:]) for row in rows[1:]], default=0)

    # Fix the random source from the seed, so the same call draws the same lines
    seed = args.seed or args.unit
    args.source.parent.mkdir(parents=True, exist_ok=True)
    args.source.write_bytes(hashlib.shake_256(seed.encode()).digest(1 << 20))

    files = sorted(args.files or [str(path) for path in pathlib.Path("rtl", args.unit).glob("*.sv")])
    candidates = {"control": [], "data": []}
    options = {}
    for name in files:
        for number, text in enumerate(pathlib.Path(name).read_text().splitlines(), 1):
            kind, found = mutants_of(text)
            if found and (name, str(number)) not in taken:
                key = f"{name}:{number}"
                candidates[kind].append(key)
                options[key] = (text.strip(), found)
    print(f"{len(candidates['control'])} control and {len(candidates['data'])} data lines "
          f"to draw from in {len(files)} files")

    # Draw both kinds before the table changes
    drawn = []
    for kind, count in (("control", args.control), ("data", args.data)):
        lines = shuf(candidates[kind], count, args.source)
        if len(lines) < count:
            sys.exit(f"only {len(lines)} {kind} lines left to draw, {count} asked")
        drawn += [(kind, key) for key in lines]

    with args.table.open("a") as table:
        for kind, key in drawn:
            name, number = key.rsplit(":", 1)
            old, found = options[key]
            new = random.Random(f"{seed}:{key}").choice(found)
            row = [f"M{next_id:03d}", args.unit, name, number, kind, old, new, args.test]
            table.write("\t".join(row) + "\n")
            print("added " + " | ".join(row))
            next_id += 1

if __name__ == "__main__":
    main()
