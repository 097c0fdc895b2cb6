#!/usr/bin/env python3
import argparse
import collections
import re
import sys
from pathlib import Path

UNITS = ["in", "guide", "splat", "grid", "slice", "map", "csr", "top"]
SECTIONS = ["lines", "cover"]


def fail(message):
    print(f"ltm-coverage: {message}")
    sys.exit(1)


# DATA FILE
def read_points(path):
    points = []
    for number, text in enumerate(Path(path).read_text(encoding="latin-1").splitlines(), 1):
        if not text.startswith("C '"):
            continue
        try:
            body, count = text[3:].rsplit("' ", 1)
            fields = dict(item.split("\x02", 1) for item in body.split("\x01")[1:])
            points.append({"fields": fields, "count": int(count)})
        except ValueError:
            fail(f"{path}:{number}: unreadable coverage point")
    return points


# Every point of the data must add up to what verilator_coverage printed, so that the figures
# rest on the tool's own reading of the file.
def check_summary(path, points):
    text = Path(path).read_text() if Path(path).exists() else ""
    for kind in ("line", "branch"):
        match = re.search(rf"^\s*{kind}\s*:.*\(\s*(\d+)/\s*(\d+)\)", text, re.M)
        if not match:
            fail(f"no {kind} figure in {path}")
        selected = [point for point in points if point["fields"].get("t") == kind]
        mine = (sum(point["count"] > 0 for point in selected), len(selected))
        if mine != (int(match.group(1)), int(match.group(2))):
            fail(f"{kind} points {mine[0]}/{mine[1]} disagree with verilator_coverage "
                 f"{match.group(1)}/{match.group(2)}")


# UNITS
# A file of rtl/ltm belongs to the unit in its name. A shared module of rtl/common belongs to
# the unit whose instance holds it.
def unit_of(file, hier):
    match = re.fullmatch(r"rtl/ltm/ant_ltm_([a-z0-9]+)(?:_\w+)?\.v", file)
    if match and match.group(1) in UNITS:
        return match.group(1)
    if file.startswith("rtl/common/"):
        parts = hier.split(".")
        if "u_dut" in parts:
            below = parts[parts.index("u_dut") + 1:]
            if below and below[0].startswith("u_") and below[0][2:] in UNITS:
                return below[0][2:]
            if below:
                return "top"
    return None


# WAIVERS
# The file has a [lines] section of "file:line[-line] reason" and a [cover] section of
# "cover_name reason". Both sections must be present, and every other line is an error.
def read_waivers(path):
    waivers, covers = [], []
    if not Path(path).exists():
        fail(f"no waiver file {path}")
    section = None
    seen = set()
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        header = re.fullmatch(r"\[(\w+)\]", text)
        if header:
            section = header.group(1)
            if section not in SECTIONS or section in seen:
                fail(f"{path}:{number}: unknown or repeated section [{section}]")
            seen.add(section)
            continue
        if section == "lines":
            match = re.fullmatch(r"(rtl/\S+):(\d+)(?:-(\d+))?\s+(\S.*)", text)
            if not match or len(match.group(4).split()) < 3:
                fail(f"{path}:{number}: a line waiver is 'file:line[-line] reason', with a real reason")
            first = int(match.group(2))
            last = int(match.group(3) or first)
            if last < first:
                fail(f"{path}:{number}: line range runs backwards")
            waivers.append({"file": match.group(1), "lines": set(range(first, last + 1)),
                            "text": text, "used": False})
        elif section == "cover":
            match = re.fullmatch(r"(\w+)\s+(\S.*)", text)
            if not match or len(match.group(2).split()) < 3:
                fail(f"{path}:{number}: a cover waiver is 'label reason', with a real reason")
            covers.append({"name": match.group(1), "text": text})
        else:
            fail(f"{path}:{number}: line outside a section")
    missing = [name for name in SECTIONS if name not in seen]
    if missing:
        fail(f"{path}: no section {', '.join('[' + name + ']' for name in missing)}")
    return waivers, covers


def waiver_for(waivers, file, line):
    found = None
    for waiver in waivers:
        if waiver["file"] == file and line in waiver["lines"]:
            waiver["used"] = True
            found = waiver
    return found


# RUNS
def check_runs(args):
    known = set()
    if args.known and Path(args.known).exists():
        known = {text.split()[0] for text in Path(args.known).read_text().splitlines()
                 if text.strip() and not text.lstrip().startswith("#")}
    runs = []
    for text in Path(args.tests).read_text().splitlines():
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        name, *seeds = text.split()
        if not seeds:
            fail(f"{args.tests}: test {name} has no seed")
        runs += [(name, seed) for seed in seeds]
    if not runs:
        fail(f"no test in {args.tests}")

    failed, missing = [], []
    for name, seed in runs:
        stem = f"{name}_{seed}"
        log = Path(args.runs) / f"{stem}.log"
        status = Path(args.runs) / f"{stem}.status"
        text = log.read_text(errors="replace") if log.exists() else ""
        passed = (status.exists() and status.read_text().strip() == "0"
                  and re.search(r"^TEST PASSED", text, re.M) and "%Error" not in text)
        if not passed:
            failed.append((stem, name in known))
        if not (Path(args.dat_dir) / f"{stem}.dat").exists():
            missing.append((stem, name in known))
    return runs, failed, missing


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figures(entry):
    parts = []
    for name, offset in (("line", 0), ("branch", 2)):
        if entry[offset + 1]:
            value = f"{percent(entry[offset], entry[offset + 1]):5.1f}% " \
                    f"({entry[offset]}/{entry[offset + 1]})"
        else:
            value = "no points"
        parts.append(f"{name} {value:<20}")
    return " ".join(parts).rstrip()


# REPORT
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--dat-dir", required=True)
    parser.add_argument("--known")
    parser.add_argument("--summary", required=True)
    parser.add_argument("--waivers", required=True)
    parser.add_argument("--target", type=float, required=True)
    parser.add_argument("--uncovered", required=True)
    args = parser.parse_args()

    runs, failed, missing = check_runs(args)
    unexpected = [stem for stem, known in missing if not known]
    if unexpected:
        fail(f"no data file from {', '.join(unexpected)}")
    if not Path(args.data).exists():
        fail(f"no merged data file {args.data}")
    points = read_points(args.data)
    waivers, cover_waivers = read_waivers(args.waivers)
    check_summary(args.summary, points)

    # Line points are blocks, case items and the legs of if-else-if chains. Branch points are
    # both legs of every other if, an absent else included, and both legs of every ?: on the
    # right of an assignment. A point on a waived line is left out of both counts.
    measured, user, waived_hit = [], [], []
    waived_points = 0
    for point in points:
        fields = point["fields"]
        file, line = fields.get("f", ""), int(fields.get("l", 0))
        page, kind, hier = fields.get("page", ""), fields.get("t", ""), fields.get("h", "")
        if page.startswith(("v_line/", "v_branch/")) and file.startswith("rtl/"):
            unit = unit_of(file, hier)
            if unit is None:
                fail(f"{file}:{line} ({hier}) belongs to no tone mapper unit")
            if waiver_for(waivers, file, line):
                waived_points += 1
                if point["count"] > 0:
                    waived_hit.append(f"{file}:{line}")
                continue
            measured.append((unit, file, line, fields.get("o", ""), kind, point["count"]))
        elif page.startswith("v_user/"):
            user.append((file, line, fields.get("o", ""), hier, point["count"]))

    if not measured:
        fail("no RTL coverage point in the data; the build needs --coverage-line")
    stale = [waiver["text"] for waiver in waivers if not waiver["used"]]
    if stale:
        fail("waiver matches no coverage point: " + "; ".join(stale))

    passes, failures = 0, []

    # RUNS
    print(f"runs: {len(runs)}, {len(runs) - len(failed)} passed, {len(failed)} failed")
    for stem, known in failed:
        print(f"  failed {stem}" + (" (known failing)" if known else ""))
        if not known:
            failures.append(f"run {stem} failed")
    for stem, _ in missing:
        print(f"  no data from {stem} (known failing)")

    # UNITS
    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    for unit, _, _, _, kind, count in measured:
        offset = 0 if kind == "line" else 2
        totals[unit][offset] += count > 0
        totals[unit][offset + 1] += 1
    print(f"line waivers: {len(waivers)}, {waived_points} points left out")
    for text in waived_hit:
        failures.append(f"waived point {text} is hit, so its line is reachable")
    for unit in UNITS:
        entry = totals[unit]
        print(f"ant_ltm_{unit:<6} {figures(entry)}")
        for name, offset in (("line", 0), ("branch", 2)):
            if not entry[offset + 1]:
                failures.append(f"ant_ltm_{unit} has no {name} points")
                continue
            value = percent(entry[offset], entry[offset + 1])
            if value < args.target:
                failures.append(f"ant_ltm_{unit} {name} coverage {value:.1f}% "
                                f"is below {args.target:g}%")
            else:
                passes += 1
    total = [sum(entry[i] for entry in totals.values()) for i in range(4)]
    print(f"total        {figures(total)}")

    # COVER POINTS
    # A cover point counts by its checker and label. One never hit must carry a waiver.
    if not user:
        fail("no cover point in the data; the build needs --coverage-user and the checkers")
    keys = collections.Counter((Path(item[0]).stem, item[2]) for item in user)
    doubled = sorted(f"{stem}.{name}" for (stem, name), count in keys.items() if count > 1)
    if doubled:
        fail("cover point bound more than once: " + ", ".join(doubled))
    waived_covers = {item["name"]: item for item in cover_waivers}
    labels = collections.Counter(item[2] for item in user)
    for name in waived_covers:
        if labels[name] > 1:
            fail(f"cover waiver {name} names a label used by more than one checker")
    hit = sum(1 for item in user if item[4] > 0)
    print(f"cover points: {len(user)}, {hit} hit, {len(user) - hit} missed")
    for file, line, name, _, count in sorted(user, key=lambda item: (item[0], item[1])):
        where = f"{Path(file).stem}.{name}"
        if count > 0:
            print(f"  hit    {where:<52} {count}")
            if name in waived_covers:
                failures.append(f"cover point {where} is hit but waived")
            else:
                passes += 1
        elif name in waived_covers:
            reason = waived_covers[name]["text"].split(None, 1)[1]
            print(f"  waived {where:<52} {reason}")
            passes += 1
        else:
            print(f"  missed {where:<52} ({file}:{line})")
            failures.append(f"cover point {where} missed")
    for item in cover_waivers:
        if item["name"] not in labels:
            failures.append(f"cover waiver names no cover point: {item['name']}")

    # UNCOVERED LINES
    with open(args.uncovered, "w") as out:
        sources = {}
        for unit, file, line, comment, kind, count in sorted(measured, key=lambda m: m[1:3]):
            if count:
                continue
            source = sources.setdefault(
                file, Path(file).read_text().splitlines() if Path(file).exists() else [])
            text = source[line - 1].strip() if line <= len(source) else ""
            out.write(f"{unit:<6} {file}:{line} {kind} {comment} | {text[:70]}\n")
    print(f"uncovered points: {args.uncovered}")

    for text in failures:
        print(f"ltm-coverage: {text}")
    print(f"{passes} passed, {len(failures)} failed")
    if failures:
        sys.exit(1)


if __name__ == "__main__":
    main()
