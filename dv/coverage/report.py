#!/usr/bin/env python3
# Line, branch and cover point coverage of the RTL

import argparse
import glob
import os
import re
import shutil
import subprocess
import sys

TARGET = 90.0
OUT = "build/coverage"
EXCLUSIONS = "dv/coverage/exclusions.txt"
COVER_PREFIX = "cp_"

# Figures below their target that are known issues, each with its reason and
# a line in the README's known issues. They are reported without failing the
# run. The keys are line, branch and cover.
known_unmet = {}

# Units of the design by file, as the microarchitecture lists them
UNITS = [
    ("Port front end", r"rdc_(port\w*|dispatch)\.sv"),
    ("Tag pipeline", r"rdc_tag_bank\w*\.sv"),
    ("Data array", r"rdc_data_bank(_group)?\.sv"),
    ("Miss tracker", r"rdc_(mshr_\w+|host_req|dmem_master)\.sv"),
    ("Speculation tracker", r"rdc_spec(_port)?\.sv"),
    ("Snoop engine", r"rdc_snoop\.sv"),
    ("Writeback buffer", r"rdc_wbb\.sv"),
    ("Ownership unit", r"rdc_own\.sv"),
    ("Register block", r"rdc_regs(_\w+)?\.sv"),
    ("Common", r"rdc_(pkg|sram_sp|sram_1r1w|fifo|rr_arb)\.sv"),
    ("Top level", r"rdc_top\.sv"),
]

# Points that are branch arms, and points that only mark a block of lines
BRANCH_KINDS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
BLOCK_KINDS = {"block"}


class CoverageError(Exception):
    pass


def in_scope(path):
    return path.startswith("rtl/") and not path.startswith("rtl/macros/")


def unit_of(path):
    name = os.path.basename(path)
    for unit, pattern in UNITS:
        if re.fullmatch(pattern, name):
            return unit
    raise CoverageError(f"{path} belongs to no unit of the report")


def line_set(text, where):
    lines = set()
    for part in text.split(","):
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", part)
        if not match:
            raise CoverageError(f"{where}: cannot parse the line list '{text}'")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        lines.update(range(first, last + 1))
    return lines


# Find the data of every passing Verilator run. Only passing runs count,
# and a failed run has failed its own step already.
def find_data(data_pattern, verdict_suffix):
    files = []
    problems = []
    skipped = []
    verdicts = sorted(glob.glob(data_pattern.replace(".coverage.dat", verdict_suffix)))
    for verdict in verdicts:
        data = verdict[: -len(verdict_suffix)] + ".coverage.dat"
        with open(verdict, encoding="utf-8") as handle:
            passed = handle.read().strip() == "PASS"
        if not passed:
            skipped.append(data)
        elif os.path.isfile(data):
            files.append(data)
        else:
            problems.append(f"{verdict} passed but wrote no {data}")
    for data in sorted(glob.glob(data_pattern)):
        if data not in files and data not in skipped:
            verdict = data[: -len(".coverage.dat")] + verdict_suffix
            problems.append(f"{data} has no verdict {verdict}")
    return files, problems, skipped


# Refuse data older than the sources, which would count old line numbers
def check_fresh(files):
    sources = []
    for pattern in ("rtl/*.sv", "rtl/*.f", "dv/**/*.sv", "dv/**/*.svh", "dv/**/*.f",
                    "dv/coverage/*.vlt"):
        sources += glob.glob(pattern, recursive=True)
    newest = max(sources, key=os.path.getmtime)
    stale = [name for name in files if os.path.getmtime(name) < os.path.getmtime(newest)]
    if stale:
        raise CoverageError(f"{len(stale)} data files are older than {newest}, rerun the tests: "
                            + " ".join(stale[:5]))


def run_tool(command):
    print("coverage: " + " ".join(command[:3]) + (" ..." if len(command) > 3 else ""))
    try:
        result = subprocess.run(command, capture_output=True, text=True)
    except OSError as error:
        raise CoverageError(f"cannot run {command[0]}: {error}") from error
    if result.returncode != 0:
        raise CoverageError(f"{command[0]} failed (exit {result.returncode}): "
                            + (result.stderr or result.stdout).strip()[-800:])
    return result.stdout


# Name a cover point by its label and the generate scopes around it
# (cp_ar_stalled g_port[2]), which the per-instance counts keep apart
def cover_name(fields):
    path = fields.get("h", "").replace("__BRA__", "[").replace("__KET__", "]")
    scopes = [part for part in path.replace("__DOT__", ".").split(".")[:-1] if "[" in part]
    return " ".join([fields["o"]] + scopes)


# Read the merged data, one point a line
def read_points(path):
    points = {}
    with open(path, encoding="latin-1") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)", text)
            if not match:
                raise CoverageError(f"{path}:{number}: cannot parse '{text[:80]}'")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            for key in ("f", "l", "t", "o"):
                if key not in fields:
                    raise CoverageError(f"{path}:{number}: point without '{key}'")
            kind = fields["t"]
            comment = fields["o"]
            if kind in ("line", "branch") and comment not in BRANCH_KINDS | BLOCK_KINDS:
                raise CoverageError(f"{path}:{number}: unknown {kind} point '{comment}'")
            if kind not in ("line", "branch", "user"):
                raise CoverageError(f"{path}:{number}: unknown point type '{kind}'")

            # Join the copies of a point from module variants and instances
            where = f"{fields['f']}:{fields['l']}"
            lines = line_set(fields["S"], where) if "S" in fields else {int(fields["l"])}
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), kind, comment)
            if kind == "user":
                key += (cover_name(fields),)
            if key in points:
                points[key]["count"] += int(match.group(2))
                points[key]["lines"] |= lines
            else:
                points[key] = {"file": fields["f"], "line": int(fields["l"]), "kind": kind,
                               "comment": comment, "lines": lines,
                               "count": int(match.group(2)), "name": key[-1]}
    return list(points.values())


# Read the exclusions, one paragraph each: file, reason and the text of every
# excluded line
def read_exclusions(path):
    if not os.path.exists(path):
        raise CoverageError(f"no exclusion file {path}")
    paragraphs = []
    current = None
    with open(path, encoding="utf-8") as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if text.startswith("#"):
                continue
            if not text:
                current = None
                continue
            key, _, value = text.partition(" ")
            value = value.strip()
            if current is None:
                current = {"where": f"{path}:{number}", "file": None, "reason": None,
                           "lines": []}
                paragraphs.append(current)
            if key not in ("file", "reason", "line") or not value:
                raise CoverageError(f"{path}:{number}: expected file, reason or line "
                                    "and its text")
            if key == "line":
                current["lines"].append(value)
            elif current[key] is not None:
                raise CoverageError(f"{path}:{number}: second {key} in one exclusion")
            else:
                current[key] = value
    return [resolve_exclusion(item) for item in paragraphs]


# Find the one place of a file whose lines read as the exclusion's lines
def resolve_exclusion(item):
    where = item["where"]
    for key in ("file", "reason"):
        if item[key] is None:
            raise CoverageError(f"{where}: exclusion without {key}")
    if not item["lines"]:
        raise CoverageError(f"{where}: exclusion without a line")
    file = item["file"]
    if not in_scope(file) or not os.path.isfile(file):
        raise CoverageError(f"{where}: {file} is no RTL file")
    with open(file, encoding="utf-8") as handle:
        source = [line.strip() for line in handle.read().split("\n")]
    count = len(item["lines"])
    places = [index + 1 for index in range(len(source) - count + 1)
              if source[index:index + count] == item["lines"]]
    if len(places) != 1:
        found = "no place" if not places else \
            f"{len(places)} places (lines {', '.join(str(line) for line in places)})"
        raise CoverageError(f"{where}: the lines of the exclusion match {found} of {file}")
    first = places[0]
    return {"file": file, "first": first, "last": first + count - 1, "reason": item["reason"],
            "where": where, "used": 0}


def excluded(exclusions, file, line):
    for item in exclusions:
        if item["file"] == file and item["first"] <= line <= item["last"]:
            item["used"] += 1
            return True
    return False


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def figure(hit, total):
    return f"{percent(hit, total):5.1f} % ({hit} of {total})"


# Group uncovered lines that no reached line separates
def gaps_of(lines):
    gaps = []
    previous = 0
    for line in sorted(lines):
        if lines[line] == 0:
            if gaps and gaps[-1][1] == previous:
                gaps[-1][1] = line
                gaps[-1][2] += 1
            else:
                gaps.append([line, line, 1])
        previous = line
    return gaps


def main():
    parser = argparse.ArgumentParser(description="Merge and judge the Verilator coverage")
    parser.add_argument("data", nargs="*", help="data files instead of build/unit and build/tb")
    parser.add_argument("--gaps", type=int, default=4, help="largest gaps shown per unit")
    args = parser.parse_args()
    os.chdir(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
    os.makedirs(OUT, exist_ok=True)

    # Resolve the exclusions to lines of the current sources
    exclusions = read_exclusions(EXCLUSIONS)
    for item in exclusions:
        span = f"{item['first']}-{item['last']}" if item["last"] > item["first"] \
            else f"{item['first']}"
        print(f"coverage: exclusion {item['where']} is {item['file']} {span}")

    # Collect the data of the unit and top-level runs
    if args.data:
        files, missing = sorted(args.data), []
        absent = [name for name in files if not os.path.isfile(name)]
        if absent:
            raise CoverageError("no such data file: " + " ".join(absent))
    else:
        unit_files, unit_missing, unit_skipped = find_data(
            "build/unit/*.coverage.dat", ".vl.verdict")
        top_files, top_missing, top_skipped = find_data(
            "build/tb/*.coverage.dat", ".verilator.verdict")
        print(f"coverage: {len(unit_files)} unit testbench runs, {len(top_files)} top-level runs")
        for data in unit_skipped + top_skipped:
            print(f"coverage: {data} not counted, its run failed")
        missing = unit_missing + top_missing
        if not unit_files:
            missing.append("no unit testbench data in build/unit "
                           "(run dv/unit/run_unit.sh verilator)")
        if not top_files:
            missing.append("no top-level test data in build/tb (run dv/run_tests.sh verilator)")
        files = unit_files + top_files
    if missing:
        raise CoverageError("missing data:\n  " + "\n  ".join(missing))
    check_fresh(files)

    # Merge, annotate and convert with the tool's own commands
    merged = f"{OUT}/merged.dat"
    run_tool(["verilator_coverage", "--write", merged] + files)
    run_tool(["verilator_coverage", "--write-info", f"{OUT}/merged.info", merged])
    shutil.rmtree(f"{OUT}/annotated", ignore_errors=True)
    run_tool(["verilator_coverage", "--annotate", f"{OUT}/annotated", "--annotate-all",
              "--annotate-points", merged])

    points = read_points(merged)
    if not points:
        raise CoverageError(f"{merged} holds no coverage point")

    # Count lines and branches per file
    files_seen = {}
    for point in points:
        if point["kind"] == "user" or not in_scope(point["file"]):
            continue
        entry = files_seen.setdefault(point["file"], {"lines": {}, "branches": [],
                                                      "excluded": [0, 0]})
        for line in point["lines"]:
            entry["lines"][line] = entry["lines"].get(line, 0) + point["count"]
        if point["comment"] in BRANCH_KINDS:
            if excluded(exclusions, point["file"], point["line"]):
                entry["excluded"][1] += 1
            else:
                entry["branches"].append(point)
    if not files_seen:
        raise CoverageError("no RTL line or branch point in the data")
    for file, entry in files_seen.items():
        for line in list(entry["lines"]):
            if excluded(exclusions, file, line):
                del entry["lines"][line]
                entry["excluded"][0] += 1
    unused = [item for item in exclusions if not item["used"]]
    if unused:
        raise CoverageError("exclusions that match no line or branch: "
                            + ", ".join(f"{item['where']} ({item['file']} {item['first']})"
                                        for item in unused))

    # Sum per unit and list the uncovered lines and branches
    units = {}
    report = []
    for file in sorted(files_seen):
        entry = files_seen[file]
        unit = units.setdefault(unit_of(file), {"lines": [0, 0], "branches": [0, 0], "gaps": []})
        lines = entry["lines"]
        missed_lines = {line for line, count in lines.items() if count == 0}
        missed_branches = [point for point in entry["branches"] if point["count"] == 0]
        unit["lines"][0] += len(lines) - len(missed_lines)
        unit["lines"][1] += len(lines)
        unit["branches"][0] += len(entry["branches"]) - len(missed_branches)
        unit["branches"][1] += len(entry["branches"])
        with open(file, encoding="utf-8") as handle:
            source = handle.read().split("\n")
        for first, last, size in gaps_of(lines):
            unit["gaps"].append((size, file, first, last, source[first - 1].strip()))
        if missed_lines or missed_branches:
            report.append(f"{file}: {len(missed_lines)} lines and {len(missed_branches)} "
                          "branches not reached")
            for line in sorted(missed_lines):
                report.append(f"  {line:5d} line      {source[line - 1].strip()}")
            for point in sorted(missed_branches, key=lambda item: item["line"]):
                report.append(f"  {point['line']:5d} {point['comment']:<10s}"
                              f"{source[point['line'] - 1].strip()}")
    with open(f"{OUT}/uncovered.txt", "w", encoding="utf-8") as handle:
        handle.write("\n".join(report) + "\n")

    # Print the figures per unit and in total
    excluded_lines = sum(entry["excluded"][0] for entry in files_seen.values())
    excluded_branches = sum(entry["excluded"][1] for entry in files_seen.values())
    print(f"coverage: {len(files)} data files, {len(files_seen)} RTL files, {excluded_lines} "
          f"lines and {excluded_branches} branches excluded by {len(exclusions)} exclusions")
    print(f"coverage: {'unit':<20s} {'lines':<26s} {'branches':<26s}")
    total_lines = [0, 0]
    total_branches = [0, 0]
    for unit, _ in UNITS:
        if unit not in units:
            continue
        figures = units[unit]
        print(f"coverage: {unit:<20s} {figure(*figures['lines']):<26s} "
              f"{figure(*figures['branches']):<26s}")
        for index in (0, 1):
            total_lines[index] += figures["lines"][index]
            total_branches[index] += figures["branches"][index]
    print(f"coverage: {'total':<20s} {figure(*total_lines):<26s} {figure(*total_branches):<26s}")

    # Show the largest gaps of each unit
    for unit, _ in UNITS:
        gaps = units.get(unit, {}).get("gaps", [])
        gaps = sorted(gaps, key=lambda gap: (-gap[0], gap[1], gap[2]))
        for size, file, first, last, text in gaps[: args.gaps]:
            span = f"{first}" if first == last else f"{first}-{last}"
            count = f"{size} line" + ("s" if size > 1 else "")
            print(f"coverage: gap in {unit}: {file}:{span} ({count}) {text[:60]}")

    # List the test plan's cover points
    covers = {}
    for point in points:
        if point["kind"] == "user" and point["comment"].startswith(COVER_PREFIX):
            covers[point["name"]] = covers.get(point["name"], 0) + point["count"]
    for name in sorted(covers):
        print(f"coverage: cover point {name} hit {covers[name]} times"
              + ("" if covers[name] else ", NOT HIT"))
    covers_hit = sum(1 for count in covers.values() if count)
    print(f"coverage: {covers_hit} of {len(covers)} cover points hit")

    # Judge each figure against its target
    results = [
        ("line", f"line coverage {figure(*total_lines)}", percent(*total_lines) >= TARGET),
        ("branch", f"branch coverage {figure(*total_branches)}",
         percent(*total_branches) >= TARGET),
        ("cover", f"cover points hit {covers_hit} of {len(covers)}",
         bool(covers) and covers_hit == len(covers)),
    ]
    failed = 0
    for metric, text, met in results:
        if met:
            print(f"coverage: {text} met")
            if metric in known_unmet:
                print(f"coverage: {metric} is listed in known_unmet but is met, remove it")
        elif metric in known_unmet:
            print(f"coverage: {text} UNMET, known issue: {known_unmet[metric]}")
        else:
            print(f"coverage: {text} UNMET")
            failed += 1
    print(f"coverage: report in {OUT} (uncovered.txt, annotated/, merged.info)")
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except CoverageError as error:
        print(f"coverage: ERROR {error}")
        sys.exit(2)
