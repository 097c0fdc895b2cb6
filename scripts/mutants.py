#!/usr/bin/env python3
import argparse
import csv
import os
import random
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("ge-gt", r">=", ">"),
    ("le-lt", r"<=(?=\s*[^=])", "<"),
    ("plus-minus", r"(?<=[\w\)\]])\s\+\s(?=[\w\(\{])", " - "),
    ("minus-plus", r"(?<=[\w\)\]])\s-\s(?=[\w\(\{])", " + "),
    ("not-drop", r"!(?=[\w\(])", ""),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("shift-dir", r">>", "<<"),
]

CONTROL_WORDS = re.compile(r"\b(if|else|case|state|valid|ready|last|sof|eol|sol|eof|cnt|count|ptr|credit|pend|busy|full|empty)\w*", re.I)


def candidate_lines(path):
    out = []
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            code = text.split("//")[0]
            stripped = code.strip()
            if not stripped or stripped.startswith(("`", "localparam", "parameter", "input", "output", "wire", "reg", "module", "endmodule")):
                continue
            if any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                out.append((number, text.rstrip("\n")))
    return out


def mutate(text, seed):
    order = list(OPERATORS)
    random.Random(seed).shuffle(order)
    for name, pattern, replacement in order:
        code, sep, comment = text.partition("//")
        if re.search(pattern, code):
            new_code = re.sub(pattern, replacement, code, count=1)
            return name, new_code + sep + comment
    return None, None


def load():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def save(rows):
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)


def draw(args):
    rows = load()
    files = sorted(os.path.join(args.dir, name) for name in os.listdir(args.dir) if name.endswith(".v"))
    pool = []
    for path in files:
        for number, text in candidate_lines(path):
            pool.append(f"{path}:{number}")
    listing = "\n".join(pool) + "\n"
    drawn = subprocess.run(["shuf", "--random-source=" + args.seed_file], input=listing,
                           capture_output=True, text=True, check=True).stdout.split()
    taken = {(row["file"], row["line"]) for row in rows}
    want = {"control": args.control, "data": args.count - args.control}
    next_id = max([int(row["id"][1:]) for row in rows] or [0]) + 1
    for entry in drawn:
        if want["control"] == 0 and want["data"] == 0:
            break
        path, number = entry.rsplit(":", 1)
        if (path, number) in taken:
            continue
        with open(path) as handle:
            text = handle.readlines()[int(number) - 1].rstrip("\n")
        kind = "control" if CONTROL_WORDS.search(text.split("//")[0]) else "data"
        if want[kind] == 0:
            continue
        operator, new = mutate(text, next_id)
        if operator is None:
            continue
        rows.append({"id": f"M{next_id:02d}", "unit": args.unit, "file": path, "line": number,
                     "kind": kind, "operator": operator, "old": text.strip(), "new": new.strip(),
                     "test": args.test})
        want[kind] -= 1
        next_id += 1
    save(rows)
    print(f"table has {len(rows)} mutants")


def apply(row, root):
    target = os.path.join(root, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if lines[index].strip() != row["old"]:
        raise RuntimeError(f"{row['id']}: line {row['line']} of {row['file']} no longer matches")
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)


def run(args):
    rows = [row for row in load() if not args.only or row["id"] in args.only.split(",")]
    killed = survived = 0
    for row in rows:
        work = os.path.join("build", "mutants", row["id"])
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        for item in ["rtl", "dv", "Makefile", "scripts", "formal"]:
            if os.path.isdir(item):
                shutil.copytree(item, os.path.join(work, item))
            elif os.path.exists(item):
                shutil.copy(item, work)
        apply(row, work)
        result = subprocess.run(["make", "-C", work, "BUILD=build"] + row["test"].split(),
                                capture_output=True, text=True)
        log = os.path.join(work, "run.log")
        with open(log, "w") as handle:
            handle.write(result.stdout + result.stderr)
        built = "MUTANT-BUILD-FAIL" not in result.stdout and "%Error" not in result.stdout + result.stderr
        if result.returncode != 0 and built:
            verdict = "killed"
            killed += 1
        elif result.returncode != 0:
            verdict = "build-error"
            survived += 1
        else:
            verdict = "survived"
            survived += 1
        print(f"{row['id']} {row['unit']} {row['kind']} {verdict} ({row['test']})")
    print(f"{killed} passed, {survived} failed")
    return 0 if survived == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--unit", required=True)
    p_draw.add_argument("--dir", required=True)
    p_draw.add_argument("--count", type=int, required=True)
    p_draw.add_argument("--control", type=int, required=True)
    p_draw.add_argument("--test", required=True)
    p_draw.add_argument("--seed-file", default="dv/mutants/seed.txt")
    p_run = sub.add_parser("run")
    p_run.add_argument("--only", default="")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
