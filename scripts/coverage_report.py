#!/usr/bin/env python3
import argparse
import collections
import re
import sys
from pathlib import Path

UNITS = ["ing", "dpc", "mrg", "me", "tnr", "ref", "csr", "common", "top"]
# Units held to the target one by one, not only in the total.
TARGET_UNITS = ["ing", "dpc", "mrg", "me", "tnr", "ref", "csr"]
SECTIONS = ["lines", "cover"]


def fail(message):
    print(f"coverage: {message}")
    sys.exit(1)


# DATA FILE
def read_points(path):
    points = []
    for text in Path(path).read_text(encoding="latin-1").splitlines():
        if not text.startswith("C '"):
            continue
        body, count = text[3:].rsplit("' ", 1)
        fields = dict(item.split("\x02", 1) for item in body.split("\x01")[1:])
        points.append({"fields": fields, "count": int(count)})
    return points


def line_set(ranges):
    lines = set()
    for part in filter(None, ranges.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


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
            match = re.fullmatch(r"(c_\w+)\s+(\S.*)", text)
            if not match or len(match.group(2).split()) < 3:
                fail(f"{path}:{number}: a cover waiver is 'c_name reason', with a real reason")
            covers.append({"name": match.group(1), "text": text})
        else:
            fail(f"{path}:{number}: line outside a section")
    missing = [name for name in SECTIONS if name not in seen]
    if missing:
        fail(f"{path}: no section {', '.join('[' + name + ']' for name in missing)}")
    return waivers, covers


def waived(waivers, file, lines):
    hit = False
    for waiver in waivers:
        if waiver["file"] == file and waiver["lines"] & lines:
            waiver["used"] = True
            hit = True
    return hit


# Every point of the data, RTL or not, must add up to what verilator_coverage printed, so that
# the figures below rest on the tool's own reading of the file.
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


# RUNS
def check_runs(args):
    known = set()
    if args.known and Path(args.known).exists():
        known = {text.split()[0] for text in Path(args.known).read_text().splitlines()
                 if text.strip() and not text.startswith("#")}
    runs = []
    for text in Path(args.tests).read_text().splitlines():
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        name, *seeds = text.split()
        runs += [(name, seed) for seed in seeds]
    if not runs:
        fail(f"no test in {args.tests}")

    failed, missing = [], []
    for name, seed in runs:
        stem = f"{name}_{seed}"
        log = Path(args.runs) / f"{stem}.log"
        status = Path(args.runs) / f"{stem}.status"
        passed = (status.exists() and status.read_text().strip() == "0" and log.exists()
                  and re.search(r"^TEST PASSED", log.read_text(errors="replace"), re.M)
                  and "%Error" not in log.read_text(errors="replace"))
        if not passed:
            failed.append(stem)
        if not (Path(args.dat_dir) / f"{stem}.dat").exists():
            missing.append((stem, name in known))
    return runs, failed, missing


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
    parser.add_argument("--target", type=float, default=90.0)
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

    # Line and branch are Verilator's own point types. Line points are always blocks, case items
    # and the legs of if-else-if chains. Branch points are both legs of every other if, an absent
    # else included, and both legs of every ?: on the right of an assignment. A continuous assign
    # without ?: has no point. A point that a waiver names by its line is left out of both counts.
    measured = []
    user = []
    waived_points = 0
    for point in points:
        fields = point["fields"]
        file, line = fields.get("f", ""), int(fields.get("l", 0))
        page, kind = fields.get("page", ""), fields.get("t", "")
        spans = line_set(fields.get("S", "")) or {line}
        entry = (file, line, fields.get("n", ""), fields.get("o", ""), kind, spans, point["count"])
        if page.startswith(("v_line/", "v_branch/")) and file.startswith("rtl/"):
            if waived(waivers, file, {line}):
                waived_points += 1
            else:
                measured.append(entry)
        elif page.startswith("v_user/"):
            user.append(entry + (fields.get("h", ""),))
    check_summary(args.summary, points)

    if not measured:
        fail("no RTL coverage point in the data")
    stale = [waiver["text"] for waiver in waivers if not waiver["used"]]
    if stale:
        fail("waiver matches no coverage point: " + "; ".join(stale))

    def unit_of(file):
        parts = file.split("/")
        return parts[1] if len(parts) > 2 else "rtl"

    totals = collections.defaultdict(lambda: [0, 0, 0, 0])
    for file, _, _, _, kind, _, count in measured:
        entry = totals[unit_of(file)]
        offset = 0 if kind == "line" else 2
        entry[offset] += count > 0
        entry[offset + 1] += 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    def figures(entry):
        line = f"{percent(entry[0], entry[1]):5.1f}% ({entry[0]}/{entry[1]})" if entry[1] \
            else "no points"
        branch = f"{percent(entry[2], entry[3]):5.1f}% ({entry[2]}/{entry[3]})" if entry[3] \
            else "no points"
        return f"line {line:<20} branch {branch}"

    passed = len(runs) - len(failed)
    print(f"runs: {len(runs)}, {passed} passed, {len(failed)} failed"
          + (f" ({', '.join(failed)})" if failed else ""))
    for stem, _ in missing:
        print(f"no data from {stem} (known failing)")
    print(f"waivers: {len(waivers)}, {waived_points} points left out")
    for unit in UNITS + sorted(set(totals) - set(UNITS)):
        print(f"rtl/{unit:<8} {figures(totals[unit])}")

    total = [sum(entry[i] for entry in totals.values()) for i in range(4)]
    print(f"total        {figures(total)}")

    failures = []

    # COVER POINTS
    # A cover point counts by its label. One that is never hit must carry a waiver with a reason.
    if not user:
        fail("no cover point in the data; the build needs --coverage-user and the cover checker")
    names = collections.Counter(item[3] for item in user)
    doubled = sorted(name for name, count in names.items() if count > 1)
    if doubled:
        fail("cover point label used more than once: " + ", ".join(doubled))
    waived_covers = {item["name"]: item for item in cover_waivers}
    hit = sum(1 for item in user if item[6] > 0)
    print(f"cover points: {len(user)}, {hit} hit, {len(user) - hit} missed")
    for file, line, _, name, _, _, count, hier in sorted(user, key=lambda item: item[3]):
        if count > 0:
            if name in waived_covers:
                failures.append(f"cover point {name} is hit but waived")
            continue
        if name in waived_covers:
            print(f"  waived {name} ({file}:{line}): {waived_covers[name]['text'].split(None, 1)[1]}")
        else:
            print(f"  missed {name} ({file}:{line})")
            failures.append(f"cover point {name} missed")
    known_names = set(names)
    for item in cover_waivers:
        if item["name"] not in known_names:
            failures.append(f"cover waiver names no cover point: {item['name']}")

    # TARGETS
    for unit in TARGET_UNITS:
        entry = totals.get(unit)
        if not entry or not entry[1] or not entry[3]:
            failures.append(f"rtl/{unit} has no line or branch points")
            continue
        for name, offset in (("line", 0), ("branch", 2)):
            value = percent(entry[offset], entry[offset + 1])
            if value < args.target:
                failures.append(f"rtl/{unit} {name} coverage {value:.1f}% is below {args.target:g}%")
    lowest = min(percent(total[0], total[1]), percent(total[2], total[3]))
    if lowest < args.target:
        failures.append(f"total coverage {lowest:.1f}% is below {args.target:g}%")

    # UNCOVERED REGIONS
    # Spans of points never hit are joined across lines that no point spans, and the largest
    # come first.
    coverable = collections.defaultdict(set)
    spans = collections.defaultdict(dict)
    for file, line, column, comment, kind, lines, count in measured:
        coverable[file].update(lines)
        if count == 0:
            for number in lines:
                spans[file].setdefault(number, []).append(f"{comment}@{line}")
    regions = []
    for file, lines in spans.items():
        for number in sorted(lines):
            previous = regions[-1] if regions and regions[-1][0] == file else None
            if previous and not coverable[file] & set(range(previous[2] + 1, number)):
                previous[2] = number
                previous[3].extend(lines[number])
                previous[4] += 1
            else:
                regions.append([file, number, number, list(lines[number]), 1])
    regions.sort(key=lambda item: (-item[4], item[0], item[1]))
    with open(args.uncovered, "w") as out:
        for file, first, last, labels, size in regions:
            source = Path(file).read_text().splitlines() if Path(file).exists() else []
            text = source[first - 1].strip() if first <= len(source) else ""
            kinds = " ".join(sorted(set(labels), key=labels.index)[:4])
            out.write(f"{file}:{first}-{last} ({size} lines; {kinds}) {text[:60]}\n")
    print(f"uncovered regions: {args.uncovered}")

    if failures:
        for text in failures:
            print(f"coverage: {text}")
        print(f"coverage target {args.target:g}% in every unit and every cover point: missed")
        sys.exit(1)
    print(f"coverage target {args.target:g}% in every unit and every cover point: met")


if __name__ == "__main__":
    main()
