#!/usr/bin/env python3
import argparse
import concurrent.futures
import csv
import fnmatch
import os
import random
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "build", "test"]

# Fixed operator list, tried in this order on a drawn line.
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("ge-gt", r">=", ">"),
    ("plus-minus", r"(?<=[\w\)\]])\s\+\s(?=[\w\(\{])", " - "),
    ("minus-plus", r"(?<=[\w\)\]])\s-\s(?=[\w\(\{])", " + "),
    ("not-drop", r"!(?=[\w\(])", ""),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("shift-dir", r">>", "<<"),
]

CONTROL_WORDS = re.compile(r"(?:\b|_)(if|else|case|state|valid|ready|last|sof|eol|sol|eof|cnt|count|ptr|credit|pend|busy|full|empty|fire|done|live|we|sel)(?:\b|_)", re.I)


def candidate_lines(path):
    out = []
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            code = text.split("//")[0]
            stripped = code.strip()
            if "rst_n" in code or re.search(r"\bfor\s*\(", code):
                continue
            if not stripped or stripped.startswith(("`", "localparam", "parameter", "input", "output", "wire", "reg", "module", "endmodule")):
                continue
            if nested_le(code) >= 0 or any(re.search(pattern, code) for _, pattern, _ in OPERATORS):
                out.append((number, text.rstrip("\n")))
    return out


def nested_le(code):
    depth = 0
    for index, char in enumerate(code):
        depth += {"(": 1, ")": -1}.get(char, 0)
        if depth > 0 and code.startswith("<=", index):
            return index
    return -1


def mutate(text, seed):
    order = list(OPERATORS) + [("le-lt", None, "<")]
    random.Random(seed).shuffle(order)
    code, sep, comment = text.partition("//")
    for name, pattern, replacement in order:
        if pattern is None:
            index = nested_le(code)
            if index >= 0:
                return name, code[:index] + "<" + code[index + 2:] + sep + comment
        elif re.search(pattern, code):
            return name, re.sub(pattern, replacement, code, count=1) + sep + comment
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
    names = [name for name in os.listdir(args.dir) if name.endswith(".v")]
    if args.files:
        names = [name for name in names if any(fnmatch.fnmatch(name, pattern) for pattern in args.files)]
    files = sorted(os.path.join(args.dir, name) for name in names)
    pool = []
    for path in files:
        for number, text in candidate_lines(path):
            pool.append(f"{path}:{number}")
    listing = "\n".join(pool) + "\n"
    drawn = subprocess.run(["shuf", "--random-source=" + args.seed_file], input=listing,
                           capture_output=True, text=True, check=True).stdout.split()
    taken = {(row["file"], row["line"]) for row in rows}
    want = {"control": args.control, "data": args.count - args.control}
    # Ids are unique across every table in the folder, so each mutant has its own work folder.
    used = [row["id"] for row in rows]
    for name in os.listdir(os.path.dirname(TABLE) or "."):
        other = os.path.join(os.path.dirname(TABLE), name)
        if name.endswith(".tsv") and os.path.abspath(other) != os.path.abspath(TABLE):
            with open(other) as handle:
                used += [row["id"] for row in csv.DictReader(handle, delimiter="\t")]
    numbers = [int(name[len(args.prefix):]) for name in used
               if name.startswith(args.prefix) and name[len(args.prefix):].isdigit()]
    next_id = max(numbers or [0]) + 1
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
        rows.append({"id": f"{args.prefix}{next_id:02d}", "unit": args.unit, "file": path, "line": number,
                     "kind": kind, "operator": operator, "old": text.strip(), "new": new.strip(),
                     "build": args.build, "test": args.test})
        want[kind] -= 1
        next_id += 1
    save(rows)
    print(f"table has {len(rows)} mutants")


def apply(row, root):
    target = os.path.join(root, row["file"])
    with open(target) as handle:
        lines = handle.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # A line that moved is followed when its text is still unique in the file.
        matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            raise RuntimeError(f"{row['id']}: line {row['line']} of {row['file']} is gone")
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    with open(target, "w") as handle:
        handle.writelines(lines)


def prepare(row):
    work = os.path.join("build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    # The committed tree is the one under test, whatever the working copy holds.
    archive = subprocess.run(["git", "archive", "HEAD"], capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", work], input=archive, check=True)
    apply(row, work)
    build = subprocess.run(["make", "-C", work, "BUILD=build", row["build"]], capture_output=True, text=True)
    with open(os.path.join(work, "build.log"), "w") as handle:
        handle.write(build.stdout + build.stderr)
    return work, build.returncode == 0


def run_test(work, test):
    result = subprocess.run(["make", "-C", work, "BUILD=build"] + test.split(), capture_output=True, text=True)
    with open(os.path.join(work, "run.log"), "a") as handle:
        handle.write(f"== {test}\n" + result.stdout + result.stderr)
    return result.returncode != 0


EQY_SCRIPT = """[gold]
read_slang -I {gold}/rtl/include --top {top} {gold_files}
hierarchy -top {top}
blackbox ant_ram_sp* ant_ram_1r1w*
prep -top {top}

[gate]
read_slang -I {gate}/rtl/include --top {top} {gate_files}
hierarchy -top {top}
blackbox ant_ram_sp* ant_ram_1r1w*
prep -top {top}

[strategy sby]
use sby
depth 2
engine smtbmc yices
"""


def prove_equal(row, work):
    # An equivalent mutant is proved with eqy against the unmutated module and its siblings.
    top = row["test"].split(":", 1)[1]
    gold = os.path.join(work, "gold")
    os.makedirs(gold, exist_ok=True)
    archive = subprocess.run(["git", "archive", "HEAD", "rtl"], capture_output=True, check=True).stdout
    subprocess.run(["tar", "-x", "-C", gold], input=archive, check=True)
    unit = os.path.dirname(row["file"])
    files = sorted(os.path.join(unit, name) for name in os.listdir(os.path.join(gold, unit)) if name.endswith(".v"))
    files += ["rtl/common/ant_ram_sp.v", "rtl/common/ant_ram_1r1w.v", "rtl/common/ant_fifo.v"]
    script = EQY_SCRIPT.format(top=top, gold=gold, gate=work,
                               gold_files=" ".join(os.path.join(gold, name) for name in files),
                               gate_files=" ".join(os.path.join(work, name) for name in files))
    config = os.path.join(work, "equal.eqy")
    with open(config, "w") as handle:
        handle.write(script)
    result = subprocess.run(["eqy", "-f", "-j", "4", "-d", os.path.join(work, "eqy"), config],
                            capture_output=True, text=True)
    with open(os.path.join(work, "eqy.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    return result.returncode == 0 and "DONE (PASS" in result.stdout


def judge(row):
    if row["test"].startswith("eqy:"):
        work = os.path.join("build", "mutants", row["id"])
        shutil.rmtree(work, ignore_errors=True)
        os.makedirs(work)
        archive = subprocess.run(["git", "archive", "HEAD", "rtl"], capture_output=True, check=True).stdout
        subprocess.run(["tar", "-x", "-C", work], input=archive, check=True)
        apply(row, work)
        return "equivalent" if prove_equal(row, work) else "not-proved"
    if row["test"].startswith("waived:"):
        return "waived"
    if row["test"].startswith("known:"):
        return "known-survivor"
    work, built = prepare(row)
    if not built:
        verdict = "build-error"
    elif not row["test"]:
        verdict = "no-test"
    else:
        verdict = "killed" if run_test(work, row["test"]) else "survived"
    # Each mutant's objects take about a third of a gigabyte; only its logs are kept.
    shutil.rmtree(os.path.join(work, "build"), ignore_errors=True)
    return verdict


def build_tail(row):
    path = os.path.join("build", "mutants", row["id"], "build.log")
    if not os.path.exists(path):
        return ["(no build log)"]
    with open(path) as handle:
        return [text.rstrip("\n") for text in handle.readlines()[-8:]]


def run(args):
    rows = [row for row in load() if not args.only or row["id"] in args.only.split(",")]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        verdicts = list(pool.map(judge, rows))
    killed = known = 0
    for row, verdict in zip(rows, verdicts):
        killed += verdict in ("killed", "equivalent", "waived")
        known += verdict == "known-survivor"
        print(f"{row['id']} {row['unit']} {row['kind']} {verdict} ({row['test']})")
        if verdict == "build-error":
            for text in build_tail(row):
                print(f"    {text}")
    # A listed survivor is reported but does not fail the run, like a listed failing test.
    failed = len(rows) - killed - known
    print(f"{killed} passed, {failed} failed, {known} skipped")
    return 0 if failed == 0 else 1


def explore(args):
    rows = load()
    known = set()
    if os.path.exists(args.known):
        with open(args.known) as handle:
            known = {text.split()[0] for text in handle if text.strip() and not text.startswith("#")}
    tests = []
    with open(args.tests) as handle:
        for text in handle:
            words = text.split()
            if words and not words[0].startswith("#") and words[0] not in known:
                tests.append(f"{args.target} T={words[0]} S={words[1]}")
    for row in rows:
        if row["test"] or (args.only and row["id"] not in args.only.split(",")):
            continue
        work, built = prepare(row)
        if not built:
            print(f"{row['id']} build-error", flush=True)
            continue
        for test in ([args.first] if args.first else []) + tests:
            if run_test(work, test):
                row["test"] = test
                break
        print(f"{row['id']} {row['test'] or 'survived all tests'}", flush=True)
        save(rows)


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--unit", required=True)
    p_draw.add_argument("--dir", required=True)
    p_draw.add_argument("--files", nargs="+", default=[], help="file name patterns within --dir")
    p_draw.add_argument("--count", type=int, required=True)
    p_draw.add_argument("--control", type=int, required=True)
    p_draw.add_argument("--build", default="sim")
    p_draw.add_argument("--test", default="")
    p_draw.add_argument("--seed-file", default="dv/mutants/seed.txt")
    p_draw.add_argument("--prefix", default="M", help="letter that starts each new row's id")
    p_run = sub.add_parser("run")
    p_run.add_argument("--only", default="")
    p_run.add_argument("--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2))
    p_explore = sub.add_parser("explore")
    p_explore.add_argument("--tests", default="dv/tests/tests.txt")
    p_explore.add_argument("--first", default="")
    p_explore.add_argument("--known", default="dv/tests/known_failing.txt")
    p_explore.add_argument("--target", default="mutant-test", help="make target that runs one test")
    p_explore.add_argument("--only", default="")
    parser.add_argument("--table", default="")
    args = parser.parse_args()
    if args.table:
        global TABLE
        TABLE = args.table
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "explore":
        explore(args)
        return 0
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
