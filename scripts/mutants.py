#!/usr/bin/env python3
"""Draw, apply and run one-line RTL mutants.

draw: picks lines once with shuf (fixed random source) from the units named on
the command line, half from control logic and half from datapath, applies the
first operator of the fixed list that changes the line, and appends the rows
to the table. run: applies each row to a copy of the tree and runs its test.
"""
import argparse
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
HEADER = "id\tfile\tline\tkind\told\tnew\ttest\n"

# fixed operator list, tried in order from the row's starting point
OPERATORS = [
    ("negate condition", r"\bif \((.*)\) begin", r"if (!(\1)) begin"),
    ("and to or", r"&&", "||"),
    ("or to and", r"\|\|", "&&"),
    ("equal to unequal", r"(?<![=!<>])==(?!=)", "!="),
    ("unequal to equal", r"!=", "=="),
    ("less to less-equal", r"(?<![<=])<(?![<=])", "<="),
    ("greater to greater-equal", r"(?<![>=-])>(?![>=])", ">="),
    ("plus to minus", r"(?<![+])\+(?![+:])", "-"),
    ("minus to plus", r"(?<![-:\[])-(?![-:>])", "+"),
    ("one to zero", r"1'b1", "1'b0"),
    ("zero to one", r"1'b0", "1'b1"),
    ("invert bit", r"<= (\w+);", r"<= ~\1;"),
    ("drop increment", r"\+ 1'b1", ""),
]

CONTROL_WORDS = re.compile(
    r"state|valid|ready|count|ptr|pointer|busy|done|kill|last|first|enable|stall|credit|pending|full|empty|if \(|case"
)


def candidate_lines(files):
    control, datapath = [], []
    for path in files:
        with open(path) as handle:
            lines = handle.readlines()
        depth_comment = False
        for number, text in enumerate(lines, 1):
            stripped = text.strip()
            if depth_comment or stripped.startswith("/*"):
                depth_comment = "*/" not in stripped
                continue
            if not stripped or stripped.startswith("//") or stripped.startswith("`"):
                continue
            if re.match(r"(module|endmodule|import|input|output|parameter|localparam|logic|typedef|end|begin|else|default|always|assign\s*$|function|endfunction|return|genvar|for|generate)", stripped):
                if not stripped.startswith("assign") and not stripped.startswith("if"):
                    continue
            if not any(re.search(op[1], text) for op in OPERATORS):
                continue
            key = f"{path}:{number}"
            (control if CONTROL_WORDS.search(text) else datapath).append(key)
    return control, datapath


def shuf(items, seed):
    source = f"/tmp/mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((str(seed) * 4096).encode())
    result = subprocess.run(
        ["shuf", f"--random-source={source}"], input="\n".join(items), capture_output=True, text=True, check=True
    )
    return [line for line in result.stdout.splitlines() if line]


def mutate(text, start):
    for step in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + step) % len(OPERATORS)]
        new, count = re.subn(pattern, replacement, text, count=1)
        if count and new != text:
            return name, new
    return None, None


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        rows = [line.rstrip("\n").split("\t") for line in handle if line.strip()]
    return rows[1:]


def draw(args):
    rows = read_table()
    taken = {(row[1], row[2]) for row in rows}
    files = []
    for folder in args.units:
        files += sorted(
            os.path.join(folder, name) for name in os.listdir(folder) if name.endswith(".sv") and "code_rom" not in name
        )
    control, datapath = candidate_lines(files)
    picked = []
    for pool, kind in ((control, "control"), (datapath, "datapath")):
        count = 0
        for key in shuf(pool, args.seed):
            path, number = key.rsplit(":", 1)
            if (path, number) in taken or count >= args.count // 2:
                continue
            picked.append((path, int(number), kind))
            count += 1
    next_id = len(rows) + 1
    with open(TABLE, "a") as handle:
        if not rows:
            handle.write(HEADER)
        for path, number, kind in picked:
            with open(path) as source:
                text = source.readlines()[number - 1].rstrip("\n")
            name, new = mutate(text, next_id)
            if new is None:
                continue
            test = args.test_for.get(path.split("/")[1], "?") if args.test_for else "?"
            handle.write(f"M{next_id:02d}\t{path}\t{number}\t{kind}\t{text.strip()}\t{new.strip()}\t{test}\n")
            next_id += 1


def run(args):
    rows = read_table()
    selected = [row for row in rows if not args.only or row[0] in args.only]
    killed = survived = unbuilt = 0
    for row in selected:
        ident, path, number, _, old, new, test = row[:7]
        work = os.path.join("build", "mutants", ident)
        shutil.rmtree(work, ignore_errors=True)
        shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
        target = os.path.join(work, path)
        with open(target) as handle:
            lines = handle.readlines()
        if lines[int(number) - 1].strip() != old:
            print(f"{ident} line gone")
            unbuilt += 1
            continue
        lines[int(number) - 1] = lines[int(number) - 1].replace(old, new)
        with open(target, "w") as handle:
            handle.writelines(lines)
        lint = subprocess.run(["make", "-s", "lint-default"], cwd=work, capture_output=True, text=True)
        if lint.returncode != 0 and "%Error" in lint.stdout + lint.stderr:
            print(f"{ident} does not build")
            unbuilt += 1
            continue
        result = subprocess.run(["make", "-s", f"run-{test}"], cwd=work, capture_output=True, text=True)
        if result.returncode != 0:
            print(f"{ident} killed by {test}")
            killed += 1
        else:
            print(f"{ident} SURVIVED {test}")
            survived += 1
    print(f"mutants: {killed} killed, {survived} survived, {unbuilt} not built")
    return 0 if survived == 0 and killed + survived > 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    draw_parser = sub.add_parser("draw")
    draw_parser.add_argument("--seed", type=int, required=True)
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--test", action="append", default=[], help="unit=test")
    draw_parser.add_argument("units", nargs="+")
    run_parser = sub.add_parser("run")
    run_parser.add_argument("--only", nargs="*")
    args = parser.parse_args()
    if args.command == "draw":
        args.test_for = dict(item.split("=") for item in args.test)
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
