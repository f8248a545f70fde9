#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table; new rows are appended, never redrawn."""
import argparse
import pathlib
import re
import subprocess

# Fault operators, tried in this order on a drawn line
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=[\w\)\]] )<=(?= )", "<"),
    (r">=", ">"),
    (r"(?<![<>=!])<(?![<=])", "<="),
    (r"(?<![<>=-])>(?![>=])", ">="),
    (r"\+ 1'b1", "+ 1'b0"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"(?<![+])\+(?![+:])", "-"),
    (r"(?<![-])-(?![-:>])", "+"),
    (r"!(?!=)", ""),
    (r"~", ""),
    (r"\^", "|"),
    (r"(?<![&])&(?![&])", "|"),
    (r"'0\b", "'1"),
    (r"'1\b", "'0"),
]

# The right-hand side of an assignment, or the whole line for conditions
ASSIGN = re.compile(r"^(\s*(?:assign\s+)?[\w\.\[\]:\-\+\(\)' ]+?\s(?:<=|=)\s)(.*)$")

CONTROL = re.compile(r"\b(state|valid|ready|done|busy|start|abort|stall|if|case|last|count|ptr|full|empty|grant|req)\w*", re.I)
SKIP = re.compile(r"^\s*(//|import|module|endmodule|parameter|localparam|input|output|logic|typedef|assert|cover|\.|`)")


def split(text):
    code, _, comment = text.partition("//")
    if re.match(r"^\s*(if|else|end|for|case|while)\b", code):
        return "", code, comment
    match = ASSIGN.match(code)
    if match:
        return match.group(1), match.group(2), comment
    return None, None, comment


def mutate(text):
    head, body, comment = split(text)
    if body is None:
        return None
    for pattern, replacement in OPERATORS:
        match = re.search(pattern, body)
        if match:
            new = head + body[: match.start()] + replacement + body[match.end():]
            return new + ("//" + comment if comment else "")
    return None


def candidates(files, allowed=None):
    rows = []
    for path in files:
        for number, text in enumerate(pathlib.Path(path).read_text().splitlines(), 1):
            if allowed is not None and f"{path}:{number}" not in allowed:
                continue
            if SKIP.match(text) or re.match(r"^\s*for\b", text) or mutate(text) is None:
                continue
            kind = "control" if CONTROL.search(text) else "data"
            rows.append((path, number, kind))
    return rows


def shuf(lines, count, seed):
    source = subprocess.run(["openssl", "enc", "-aes-256-ctr", "-pass", f"pass:{seed}", "-nosalt"],
                            input=b"\0" * 65536, capture_output=True, check=True).stdout
    seed_file = pathlib.Path("/tmp/wk_mutant_seed")
    seed_file.write_bytes(source)
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={seed_file}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return [line for line in result.stdout.splitlines() if line]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--unit", required=True)
    parser.add_argument("--test", required=True)
    parser.add_argument("--control", type=int, required=True)
    parser.add_argument("--data", type=int, required=True)
    parser.add_argument("--seed", required=True)
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--lines", help="file of path:line pairs, the only lines drawn from")
    parser.add_argument("files", nargs="+")
    args = parser.parse_args()

    table = pathlib.Path(args.table)
    existing = table.read_text().splitlines() if table.exists() else []
    if not existing:
        existing = ["id\tunit\tfile\tline\tkind\told\tnew\ttest"]
    taken = {(row.split("\t")[2], row.split("\t")[3]) for row in existing[1:]}
    next_id = max((int(row.split("\t")[0][1:]) for row in existing[1:]), default=0) + 1

    allowed = None
    if args.lines:
        allowed = {line.strip() for line in pathlib.Path(args.lines).read_text().splitlines() if line.strip()}
    pool = [row for row in candidates(args.files, allowed) if (row[0], str(row[1])) not in taken]
    for kind, count in (("control", args.control), ("data", args.data)):
        lines = [f"{path}:{number}" for path, number, k in pool if k == kind]
        for drawn in shuf(lines, count, f"{args.seed}-{kind}"):
            path, number = drawn.rsplit(":", 1)
            old = pathlib.Path(path).read_text().splitlines()[int(number) - 1]
            new = mutate(old)
            existing.append("\t".join([f"M{next_id:02d}", args.unit, path, number, kind,
                                       old.strip(), new.strip(), args.test]))
            next_id += 1
    table.write_text("\n".join(existing) + "\n")


if __name__ == "__main__":
    main()
