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
MAX_WAIVED = 2
XPROP_TIMEOUT = int(os.environ.get("MUTANT_PROOF_TIMEOUT", "3600"))
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "build", "test"]

# Test targets a row can name, each with the target that looks its test up in the unmutated build
# and the log its run leaves in the mutant's build folder.
RUNNERS = {
    "mutant-test": ("mutant-lookup", "mutant_{T}.log"),
    "ltm-mutant-test": ("ltm-mutant-lookup", "ltm_mutant_{T}_{S}.log"),
}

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
    # Columns after the fixed ones, such as a note, are kept.
    extra = [name for name in (rows[0] if rows else {}) if name not in FIELDS]
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS + extra, delimiter="\t", lineterminator="\n")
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


def parse_test(test):
    """Splits a test target with T= and S= into its parts, or raises ValueError with the reason."""
    words = test.split()
    if not words or words[0] not in RUNNERS:
        raise ValueError(f"{words[0] if words else 'an empty test'} is no test target of the runner")
    values = dict(word.split("=", 1) for word in words[1:] if "=" in word)
    if len(words) != 3 or sorted(values) != ["S", "T"] or not re.fullmatch(r"\w+", values["T"]) \
            or not re.fullmatch(r"\d+", values["S"]):
        raise ValueError(f"{test} does not name one test as T=<name> S=<seed>")
    return words[0], values["T"], values["S"]


def run_test(work, test):
    """Runs one test on a mutant: killed, survived, no-such-test or not-run."""
    target, name, seed = parse_test(test)
    result = subprocess.run(["make", "-C", work, "BUILD=build"] + test.split(), capture_output=True, text=True)
    with open(os.path.join(work, "run.log"), "a") as handle:
        handle.write(f"== {test}\n" + result.stdout + result.stderr)
    if result.returncode == 0:
        return "survived"
    # A failure counts as a kill only when the log shows that the runner started the test.
    log = os.path.join(work, "build", RUNNERS[target][1].format(T=name, S=seed))
    lines = open(log, errors="replace").read().splitlines() if os.path.exists(log) else []
    if f"TEST FAILED {name}: no such test" in lines:
        return "no-such-test"
    started = re.compile(rf"\[\d+\] test {name} seed {seed}")
    return "killed" if any(started.fullmatch(line) for line in lines) else "not-run"


EQY_SCRIPT = """[gold]
read_slang -I {gold}/rtl/include --top {top} {gold_files}
hierarchy -top {top}
prep -top {top}

[gate]
read_slang -I {gate}/rtl/include --top {top} {gate_files}
hierarchy -top {top}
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


XPROP_READ = """read_slang -I rtl/include --top mut_{unit}_unit {rtl} unit.sv
hierarchy -top mut_{unit}_unit
proc
flatten
"""

XPROP_QUERY = XPROP_READ + """select -set target w:*.{register} %ci1 t:$aldff %i
tee -q -o target.txt dump @target
"""

# Small memories become flops. A large one is cut free, which the unit's harness must allow by
# checking that nothing unknown reaches its ports. Undefined constants of the design become free
# values, so that the register's reset value is the only source of x.
XPROP_SBY = """[options]
mode prove
timeout {timeout}
vcd off

[engines]
abc pdr

[script]
""" + XPROP_READ + """memory_collect
memory_map -formal t:$mem_v2 r:SIZE<=64 %i
cutpoint t:$mem_v2
setundef -anyseq
connect -port {cell} AD {unknown}
async2sync
formalff -clk2ff -ff2anyinit
opt_expr -keepdc
opt_clean
xprop -split-ports -assume-def-inputs -formal
opt_clean
read_verilog -sv -formal -I rtl/include check.sv
prep -top mut_{unit}_check

[files]
rtl
unit.sv
check.sv
"""


def reset_register(row):
    # The row must change a reset constant made of one repeated bit, and its register is the one
    # the line assigns.
    old, new = row["old"], row["new"]
    diff = [i for i in range(min(len(old), len(new))) if old[i] != new[i]]
    register = old.split("<=")[0].strip()
    if len(old) != len(new) or len(diff) != 1 or old[diff[0]] not in "01" \
            or not old[:diff[0]].endswith("1'b") or not re.fullmatch(r"[A-Za-z_]\w*", register):
        raise RuntimeError(f"{row['id']}: an xprop proof needs a reset constant of one bit changed")
    return register, old[diff[0]]


def prove_unobservable(row, work):
    # With the register's reset value unknown (x, which stands for the original value and the
    # mutant's) and x tracked by xprop, the unit must drive no unknown output bit after reset. The
    # flop found must be the register's, with the reset value the row changes. The test names the
    # harness, and the RTL is read from the folder of the row's file.
    unit = row["test"].split(":", 1)[1]
    register, value = reset_register(row)
    rtl = sorted(os.path.join(folder, name) for folder in ("rtl/common", os.path.dirname(row["file"]))
                 for name in os.listdir(os.path.join(work, folder)) if name.endswith(".v"))
    for name in ("unit", "check"):
        shutil.copy(os.path.join(work, "dv", "mutants", f"{unit}_{name}.sv"), os.path.join(work, f"{name}.sv"))
    with open(os.path.join(work, "query.ys"), "w") as handle:
        handle.write(XPROP_QUERY.format(unit=unit, rtl=" ".join(rtl), register=register))
    query = subprocess.run(["yosys", "-q", "-l", "query.log", "query.ys"], cwd=work,
                           capture_output=True, text=True)
    target = os.path.join(work, "target.txt")
    text = open(target).read() if query.returncode == 0 and os.path.exists(target) else ""
    cells = re.findall(r"cell \$aldff (\S+)", text)
    width = re.findall(r"parameter \\WIDTH (\d+)", text)
    reset = re.findall(r"connect \\AD (\S+)", text)
    if len(cells) != 1 or len(width) != 1 or reset != [f"{width[0]}'{value * int(width[0])}"]:
        with open(os.path.join(work, "sby.log"), "w") as handle:
            handle.write(f"no single flop of {register} with reset value {value}\n{text}")
        return False
    with open(os.path.join(work, "unknown.sby"), "w") as handle:
        handle.write(XPROP_SBY.format(unit=unit, rtl=" ".join(rtl), cell=cells[0],
                                      unknown=f"{width[0]}'b{'x' * int(width[0])}",
                                      timeout=XPROP_TIMEOUT))
    result = subprocess.run(["sby", "-f", "-d", "proof", "unknown.sby"], cwd=work,
                            capture_output=True, text=True)
    with open(os.path.join(work, "sby.log"), "w") as handle:
        handle.write(result.stdout + result.stderr)
    status = ""
    if os.path.exists(os.path.join(work, "proof", "status")):
        with open(os.path.join(work, "proof", "status")) as handle:
            status = (handle.read().split() or [""])[0]
    return result.returncode == 0 and status == "PASS"


def committed(path):
    """The text of a file in the committed tree, or None."""
    result = subprocess.run(["git", "show", f"HEAD:{path}"], capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def module_of(source):
    found = re.search(r"^\s*module\s+(\w+)", source or "", re.M)
    return found.group(1) if found else ""


def resolve(rows):
    """Looks up every row's check in the committed tree, before any mutant runs, and returns the
    reason of each row whose check cannot run, by id."""
    reasons = {}
    wanted = {}
    for row in rows:
        if row["test"].startswith("waived:"):
            continue
        test = row["test"].split(" known: ", 1)[0]
        try:
            if test.startswith("eqy:"):
                # The proof reads the row's own module as its top, so that it cannot pass on a
                # design the mutant is not in.
                top = test.split(":", 1)[1]
                module = module_of(committed(row["file"]))
                if top != module:
                    raise ValueError(f"eqy top {top or '(none)'} is not {module or 'a module'} of {row['file']}")
            elif test.startswith("xprop:"):
                unit = test.split(":", 1)[1]
                for name in ("unit", "check"):
                    path = f"dv/mutants/{unit}_{name}.sv"
                    if not re.fullmatch(r"\w+", unit) or module_of(committed(path)) != f"mut_{unit}_{name}":
                        raise ValueError(f"no harness module mut_{unit}_{name} in {path}")
                reset_register(row)
            else:
                target, name, _ = parse_test(test)
                wanted.setdefault(RUNNERS[target][0], {}).setdefault(name, []).append(row["id"])
        except (ValueError, RuntimeError) as error:
            reasons[row["id"]] = str(error)
    # Test names are looked up in the unmutated build of the working tree, which is the committed
    # tree in CI. A mutant's own log is checked again after its run.
    for lookup, names in wanted.items():
        result = subprocess.run(["make", "--no-print-directory", lookup, "T=" + " ".join(sorted(names))],
                                capture_output=True, text=True)
        found = set(re.findall(r"^TEST FOUND (\w+)$", result.stdout, re.M))
        tail = "" if found else " (" + " | ".join((result.stdout + result.stderr).strip().splitlines()[-3:]) + ")"
        for name, ids in names.items():
            for ident in ids if name not in found else []:
                reasons[ident] = f"make {lookup} finds no test {name}{tail}"
    return reasons


def check(row):
    """Runs the row's check on a copy: killed, equivalent, survived, not-proved, build-error,
    no-such-test or not-run."""
    test = row["test"]
    work = os.path.join("build", "mutants", row["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    if test.startswith(("eqy:", "xprop:")):
        archive = subprocess.run(["git", "archive", "HEAD", "rtl", "dv/mutants"], capture_output=True,
                                 check=True).stdout
        subprocess.run(["tar", "-x", "-C", work], input=archive, check=True)
        if test.startswith("eqy:"):
            apply(row, work)
            proved = prove_equal(row, work)
        else:
            proved = prove_unobservable(row, work)
        return "equivalent" if proved else "not-proved"
    work, built = prepare(row)
    verdict = run_test(work, test) if built else "build-error"
    # Each mutant's objects take about a third of a gigabyte; only its logs are kept.
    objects = os.path.join(work, "build")
    for name in os.listdir(objects) if os.path.isdir(objects) else []:
        if re.fullmatch(r"([a-z]+_)?mutant_.*\.log", name):
            shutil.copy(os.path.join(objects, name), os.path.join(work, name))
    shutil.rmtree(objects, ignore_errors=True)
    return verdict


def judge(row):
    # A waived row names no check. A row listed as known names the check it is run with in front of
    # its reason, and it passes only by surviving that check, so that the list shrinks.
    if row["test"].startswith("waived:"):
        return "waived", []
    try:
        if " known: " in row["test"]:
            verdict = check(dict(row, test=row["test"].split(" known: ", 1)[0]))
            return ("known-survivor" if verdict in ("survived", "not-proved") else "known-" + verdict), []
        return check(row), []
    except Exception as error:
        return "error", [f"{type(error).__name__}: {error}"]


def build_tail(row):
    path = os.path.join("build", "mutants", row["id"], "build.log")
    if not os.path.exists(path):
        return ["(no build log)"]
    with open(path) as handle:
        return [text.rstrip("\n") for text in handle.readlines()[-8:]]


def run(args):
    rows = [row for row in load() if not args.only or row["id"] in args.only.split(",")]
    unknown = sorted(set(args.only.split(",")) - {row["id"] for row in rows}) if args.only else []
    reasons = resolve(rows)
    runnable = [row for row in rows if row["id"] not in reasons]
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        results = dict(zip((row["id"] for row in runnable), pool.map(judge, runnable)))
    passed = failed = waived = known = 0
    for row in rows:
        verdict, notes = results.get(row["id"]) or ("no-such-test", [reasons[row["id"]]])
        passed += verdict in ("killed", "equivalent")
        waived += verdict == "waived"
        known += verdict == "known-survivor"
        failed += verdict not in ("killed", "equivalent", "waived", "known-survivor")
        print(f"{row['id']} {row['unit']} {row['kind']} {verdict} ({row['test']})")
        for text in notes + (build_tail(row) if verdict.endswith("build-error") else []):
            print(f"    {text}")
    for ident in unknown:
        print(f"{ident} is not in {TABLE}")
        failed += 1
    # The table may waive two rows at most, whoever runs it.
    all_waived = sum(row["test"].startswith("waived:") for row in load())
    if all_waived > MAX_WAIVED:
        print(f"{all_waived} rows waived, {MAX_WAIVED} allowed")
        failed += all_waived - MAX_WAIVED
    print(f"{passed} passed, {failed} failed, {waived} waived, {known} known survivors")
    return 0 if failed == 0 else 1


def check_lines(args):
    # Every row's old text must stand at its line, so that a moved line is seen before a run.
    moved = 0
    for row in load():
        with open(row["file"]) as handle:
            lines = handle.readlines()
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            found = [str(number + 1) for number, text in enumerate(lines) if text.strip() == row["old"]]
            print(f"{row['id']}: {row['file']}:{row['line']} does not hold its old text"
                  f" (found at {', '.join(found) or 'no line'})")
            moved += 1
    print(f"{len(load()) - moved} rows at their lines, {moved} moved or gone")
    reasons = resolve(load())
    for ident, reason in sorted(reasons.items()):
        print(f"{ident}: {reason}")
    print(f"{len(reasons)} rows name a check that cannot run")
    return 0 if moved == 0 and not reasons else 1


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
            if run_test(work, test) == "killed":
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
    p_run.add_argument("--jobs", type=int,
                       default=int(os.environ.get("MUTANT_JOBS", max(1, (os.cpu_count() or 2) // 2))))
    sub.add_parser("check")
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
    if args.command == "check":
        return check_lines(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
