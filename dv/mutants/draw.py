#!/usr/bin/env python3
"""Draw one-line RTL faults for a unit and append them to mutants.tsv.

Lines are drawn with shuf from the unit's files, keeping only lines where
an operator of the fixed list applies. Half of each draw is control logic.
Rows are only ever added, never rewritten. The drop command removes rows
whose drawn text is gone from their file, and rows named on the command line,
which must be rows that the mutant run reported as not building.
"""
import argparse
import re
import subprocess
import sys
from pathlib import Path

TABLE = Path(__file__).with_name("mutants.tsv")
HEADER = ("# deliberate test bugs: each row is a one-line fault applied to a copy of the tree "
          "by run_mutants.sh, never to the product\n"
          "id\tunit\tfile\tline\tclass\told\tnew\ttest\n")

# fixed operator list, tried in this order on each drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<![<>=!])>=", ">"),
    (r"(?<![<>=!-])>(?!=)", ">="),
    (r"\+ 1'b1", "- 1'b1"),
    (r"- 1'b1", "+ 1'b1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"= !", "= "),
    (r"& ~", "& "),
    (r"(?<![&|])& (?!&)", "| "),
]

CONTROL = re.compile(r"valid|ready|state|ptr|count|grant|req|enable|_en\b|last|full|empty|free|busy|halt|run")
SKIP = re.compile(r"^\s*(//|assert|assume|cover|module|endmodule|import|parameter|localparam|typedef|input|output|\.|\$)")


def mutate(text):
    code = text.split("//")[0]
    for pattern, repl in OPERATORS:
        match = re.search(pattern, code)
        if match:
            return code[: match.start()] + repl + code[match.end():] + text[len(code):]
    return None


def drop(ids):
    rows = TABLE.read_text().splitlines(keepends=True)
    kept = []
    for row in rows:
        fields = row.rstrip("\n").split("\t")
        if not row.startswith("M"):
            kept.append(row)
            continue
        path = Path(fields[2])
        gone = not path.exists() or fields[5] not in (text.strip() for text in
                                                      path.read_text().splitlines())
        if gone or fields[0] in ids:
            print(f"dropped {fields[0]}: {'text gone' if gone else 'does not build'}")
        else:
            kept.append(row)
    TABLE.write_text("".join(kept))


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "drop":
        drop(set(sys.argv[2:]))
        return
    parser = argparse.ArgumentParser()
    parser.add_argument("unit")
    parser.add_argument("count", type=int)
    parser.add_argument("test")
    parser.add_argument("files", nargs="+")
    parser.add_argument("--kind", choices=("control", "data"),
                        help="draw every row of this kind, to refill the kind of dropped rows")
    args = parser.parse_args()

    candidates = {"control": [], "data": []}
    for name in args.files:
        for number, text in enumerate(Path(name).read_text().splitlines(), 1):
            if SKIP.match(text) or "<=" not in text and "=" not in text and "if" not in text:
                continue
            if mutate(text) is None:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            candidates[kind].append(f"{name}\t{number}")

    rows = TABLE.read_text().splitlines(keepends=True) if TABLE.exists() else [HEADER]
    next_id = max((int(row.split("\t")[0][1:]) for row in rows if row.startswith("M")),
                  default=0) + 1
    wants = (("control", (args.count + 1) // 2), ("data", args.count // 2))
    if args.kind:
        wants = ((args.kind, args.count),)
    for kind, want in wants:
        pool = "\n".join(candidates[kind]) + "\n"
        drawn = subprocess.run(["shuf", "-n", str(want)], input=pool, text=True,
                               capture_output=True, check=True).stdout.split("\n")
        for entry in filter(None, drawn):
            name, number = entry.split("\t")
            text = Path(name).read_text().splitlines()[int(number) - 1]
            new = mutate(text)
            rows.append(f"M{next_id:02d}\t{args.unit}\t{name}\t{number}\t{kind}\t"
                        f"{text.strip()}\t{new.strip()}\t{args.test}\n")
            next_id += 1
    TABLE.write_text("".join(rows))


if __name__ == "__main__":
    main()
