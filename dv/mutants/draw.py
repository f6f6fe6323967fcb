#!/usr/bin/env python3
"""Draw mutant lines for one unit and append them to the mutant table."""

import argparse
import pathlib
import random
import re
import subprocess
import sys

TABLE = pathlib.Path(__file__).with_name("mutants.tsv")
NOTE = "# Deliberate test bugs: each row is planted in a copy of the sources only, never in the product\n"
HEADER = "id\tunit\tfile\tline\tkind\toperator\told\tnew\ttest\n"

CONTROL_HINT = re.compile(r"\b(if|else|case|valid|ready|state|full|empty|count|gen|pending|busy|done|"
                          r"req|gnt|arm|start|stop|enable|halt)\b")

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("eq-to-ne", r"==", "!="),
    ("ne-to-eq", r"!=", "=="),
    ("and-to-or", r"&&", "||"),
    ("or-to-and", r"\|\|", "&&"),
    ("ge-to-gt", r">=", ">"),
    ("le-to-lt", r"<=", "<"),
    ("lt-to-le", r"(?<![<=])<(?![<=])", "<="),
    ("plus-to-minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus-to-plus", r"(?<![-])-(?![-:>])", "+"),
    ("one-to-zero", r"1'b1", "1'b0"),
    ("zero-to-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?!=)", ""),
    ("int-plus-one", r"(?<![\w'])([1-9][0-9]*)(?![\w'])", None),
]


def candidate_lines(path):
    lines = path.read_text().splitlines()
    picks = []
    for number, text in enumerate(lines, start=1):
        code = text.split("//")[0]
        stripped = code.strip()
        if not stripped or stripped.startswith(("module", "import", "localparam", "parameter", "input", "output",
                                                "logic", "typedef", "endmodule", "end", "begin", ".")):
            continue
        # Reset branches are left out, since every test kills them at once
        if re.search(r"\brst_n\b", code):
            continue
        if mutate(code) is None:
            continue
        picks.append((number, text))
    return picks


def inside_parentheses(text, position):
    before = text[:position]
    return before.count("(") > before.count(")")


def inside_brackets(text, position):
    before = text[:position]
    return before.count("[") > before.count("]")


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        match = re.search(pattern, text)
        # A relational operator must sit inside parentheses, never be a nonblocking assignment
        while match and name in ("le-to-lt", "lt-to-le", "ge-to-gt") and not inside_parentheses(text, match.start()):
            match = re.search(pattern, text[match.end():]) and re.compile(pattern).search(text, match.end())
        # Widths and part selects stay as they are, so a mutant still builds
        while match and name in ("plus-to-minus", "minus-to-plus", "int-plus-one") and inside_brackets(text, match.start()):
            match = re.compile(pattern).search(text, match.end())
        if not match:
            continue
        if replacement is None:
            value = int(match.group(1))
            new = text[:match.start()] + str(value + 1) + text[match.end():]
        else:
            new = text[:match.start()] + replacement + text[match.end():]
        return name, new
    return None


def shuf(items, seed_word):
    """Shuffle with shuf so that the draw is reproducible from its seed word."""
    data = "\n".join(items) + "\n"
    seed_source = f"<(yes {seed_word})"
    result = subprocess.run(["bash", "-c", f"shuf --random-source={seed_source}"], input=data,
                            capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("test")
    parser.add_argument("--count", type=int, required=True)
    parser.add_argument("--seed", default="walnut")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    rows = TABLE.read_text().splitlines(keepends=True) if TABLE.exists() else [NOTE, HEADER]
    # Number after the highest id, since rows whose line is gone leave the table
    next_id = max((int(row.split("\t")[0][1:]) for row in rows if row.startswith("M")), default=0) + 1
    # Skip lines that already carry a row, so a later draw never repeats a fault
    taken = {(row.split("\t")[2], row.split("\t")[6]) for row in rows if row.startswith("M")}
    control, other = [], []
    for name in args.files:
        for number, text in candidate_lines(pathlib.Path(name)):
            if (name, text.strip()) in taken:
                continue
            key = f"{name}:{number}"
            (control if CONTROL_HINT.search(text) else other).append(key)

    # Draw half from control lines, and fill from the other kind where one runs short
    half = args.count // 2
    control_drawn = shuf(control, args.seed)
    other_drawn = shuf(other, args.seed)
    take_other = min(half, len(other_drawn))
    take_control = min(args.count - take_other, len(control_drawn))
    take_other = min(args.count - take_control, len(other_drawn))
    drawn = control_drawn[:take_control] + other_drawn[:take_other]
    if len(drawn) < args.count:
        sys.exit(f"{args.unit}: only {len(drawn)} candidate lines")

    for key in drawn:
        name, number = key.rsplit(":", 1)
        text = pathlib.Path(name).read_text().splitlines()[int(number) - 1]
        operator, new = mutate(text.split("//")[0])
        kind = "control" if key in control else "data"
        rows.append(f"M{next_id:02d}\t{args.unit}\t{name}\t{number}\t{kind}\t{operator}\t{text.strip()}\t"
                    f"{new.strip()}\t{args.test}\n")
        print(f"drew M{next_id:02d} {key} {operator}")
        next_id += 1
    TABLE.write_text("".join(rows))


if __name__ == "__main__":
    main()
