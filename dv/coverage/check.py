#!/usr/bin/env python3
import argparse
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict

RECORD = re.compile(r"^C '(.*)' (\d+)$")
TYPES = ("line", "branch", "covergroup")


def fail(errors, message):
    errors.append(message)
    print(f"ERROR: {message}", file=sys.stderr)


# REGISTRY AND DATA FILES


def data_files(registry, runs, errors):
    files = []
    with open(registry) as handle:
        for text in handle:
            fields = text.split()
            if not fields or fields[0].startswith("#"):
                continue
            name, flags = fields[0], fields[4:]
            if "v" not in flags:
                continue
            run = os.path.join(runs, name, "verilator")
            if "xfail" in flags:
                print(f"note: {name} is a known failure, its data is left out")
                continue
            try:
                with open(os.path.join(run, "result")) as result:
                    status = result.read().strip()
            except OSError:
                status = "no result"
            if status == "no result":
                fail(errors, f"{name}: no Verilator result, run make test first")
                continue
            if status != "passed":
                fail(errors, f"{name}: Verilator run {status}, so its data is not counted")
                continue
            data = os.path.join(run, "coverage.dat")
            if not os.path.isfile(data):
                fail(errors, f"{name}: no coverage data in {run}")
                continue
            files.append(data)
    return files


def read_points(path, errors):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        for number, text in enumerate(handle, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            match = RECORD.match(text)
            if not match:
                fail(errors, f"{path}:{number}: unparsed line: {text[:120]!r}")
                continue
            fields = {}
            for pair in match.group(1).split("\x01"):
                if not pair:
                    continue
                key, separator, value = pair.partition("\x02")
                if not separator:
                    fail(errors, f"{path}:{number}: unparsed field {pair!r}")
                    continue
                fields[key] = value
            if not {"f", "l", "t"} <= fields.keys() or fields["t"] not in TYPES:
                fail(errors, f"{path}:{number}: unexpected point {fields}")
                continue
            points.append((fields, int(match.group(2))))
    return points


# EXCLUSIONS


def read_exclusions(path, errors):
    exclusions = []
    with open(path) as handle:
        for number, text in enumerate(handle, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            fields = [field.strip() for field in text.split(" | ")]
            if len(fields) != 3 or not all(fields):
                fail(errors, f"{path}:{number}: want 'file | source text | reason'")
                continue
            exclusions.append({"file": fields[0], "text": fields[1], "reason": fields[2],
                               "region": " ... " in fields[1], "where": f"{path}:{number}",
                               "matched": 0})
    return exclusions


def source_lines(path, cache, errors):
    if path not in cache:
        try:
            with open(path, encoding="utf-8") as handle:
                cache[path] = handle.read().split("\n")
        except OSError:
            fail(errors, f"source {path} of a coverage point is missing")
            cache[path] = []
    return cache[path]


# A region runs from a line holding its opening text to the matching `endif or closing text
def in_region(exclusion, lines, index):
    opening, closing = exclusion["text"].split(" ... ", 1)
    depth = 0
    inside = False
    for number, text in enumerate(lines[: index + 1]):
        if not inside:
            if opening in text:
                inside, depth = True, 0
            continue
        if text.lstrip().startswith(("`ifdef", "`ifndef")):
            depth += 1
        elif closing in text:
            if depth == 0:
                inside = number == index
            else:
                depth -= 1
    return inside


def excluded_by(point, exclusions, cache, errors):
    lines = source_lines(point["f"], cache, errors)
    index = int(point["l"]) - 1
    text = lines[index] if 0 <= index < len(lines) else ""
    for exclusion in exclusions:
        if not fnmatch.fnmatch(point["f"], exclusion["file"]):
            continue
        if exclusion["region"]:
            if in_region(exclusion, lines, index):
                return exclusion
        elif exclusion["text"] in text:
            return exclusion
    return None


def line_list(point):
    spans = point.get("S", point["l"])
    lines = []
    for span in spans.split(","):
        first, _, last = span.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


# Verilator puts points only on procedural blocks and ?: operators. A module built from
# continuous assignments and instances alone has none, which is not a missing run.
def has_code_points(path):
    with open(path) as handle:
        text = handle.read()
    text = re.sub(r"`ifndef\s+SYNTHESIS.*?`endif", "", text, flags=re.S)
    text = re.sub(r"//[^\n]*", "", text)
    return re.search(r"\b(always\w*|initial|function|task)\b|\?", text) is not None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--registry", required=True)
    parser.add_argument("--runs", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--design", required=True, help="file list whose modules must all have data")
    parser.add_argument("--groups", required=True, help="covergroups that must be present")
    parser.add_argument("--lines", type=float, required=True, help="least line figure in percent")
    parser.add_argument("--branches", type=float, required=True, help="least branch figure in percent")
    parser.add_argument("--merge", default="verilator_coverage")
    arguments = parser.parse_args()
    errors = []

    # MERGE
    files = data_files(arguments.registry, arguments.runs, errors)
    if not files:
        fail(errors, "no coverage data at all")
        return 1
    os.makedirs(arguments.out, exist_ok=True)
    merged = os.path.join(arguments.out, "merged.dat")
    if os.path.exists(merged):
        os.remove(merged)
    try:
        status = subprocess.run([arguments.merge, "--write", merged] + files).returncode
    except OSError as error:
        status = error
    if status != 0 or not os.path.isfile(merged):
        fail(errors, f"merging the coverage data failed ({status})")
        return 1
    points = read_points(merged, errors)
    exclusions = read_exclusions(arguments.exclusions, errors)
    print(f"{len(files)} data files merged into {merged}")

    # Instances of one module and runs of one bench add up on the source position
    counts = defaultdict(int)
    keys = {}
    groups = defaultdict(dict)
    for fields, count in points:
        if fields["t"] == "covergroup":
            group = fields.get("page", "").split("/")[-1].replace("__vlAnonCG_", "")
            name = fields.get("h", "").replace("__vlAnonCG_", "")
            groups[group][name] = groups[group].get(name, 0) + count
            continue
        if not fields["f"].startswith("rtl/"):
            continue
        key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields["t"], fields.get("o", ""))
        counts[key] += count
        keys[key] = fields

    # LINES AND BRANCHES
    cache = {}
    line_state = defaultdict(lambda: True)
    branch = defaultdict(lambda: [0, 0])
    missed_branches = []
    excluded = 0
    seen_files = set()
    for key, count in sorted(counts.items()):
        point = keys[key]
        # A region holds code outside the design, which may run. A line exclusion names code
        # that cannot be reached, so it takes only the points of that line that were not hit.
        seen_files.add(point["f"])
        exclusion = excluded_by(point, exclusions, cache, errors)
        if exclusion and (exclusion["region"] or not count):
            exclusion["matched"] += 1
            excluded += 1
            continue
        if point["t"] == "line":
            for line in line_list(point):
                line_state[(point["f"], line)] &= count > 0
        else:
            branch[point["f"]][1] += 1
            if count:
                branch[point["f"]][0] += 1
            else:
                missed_branches.append(f"{point['f']}:{point['l']} {point.get('o', '')}")
    for exclusion in exclusions:
        if not exclusion["matched"]:
            fail(errors, f"{exclusion['where']}: exclusion matches no point left unreached "
                 f"({exclusion['file']} | {exclusion['text']})")

    per_file = defaultdict(lambda: [0, 0])
    missed_lines = []
    for (path, line), hit in sorted(line_state.items()):
        per_file[path][1] += 1
        if hit:
            per_file[path][0] += 1
        else:
            missed_lines.append(f"{path}:{line}")

    # A module that no run built would drop out of both figures
    with open(arguments.design) as handle:
        for text in handle:
            path = text.strip()
            if not path.endswith(".sv") or path.endswith("_pkg.sv") or path in seen_files:
                continue
            if has_code_points(path):
                fail(errors, f"{path} has no line points in any run")
            else:
                print(f"{path}: no procedural code or ?: outside its assertions, so no points")

    report = os.path.join(arguments.out, "missed.txt")
    with open(report, "w") as handle:
        handle.write("\n".join(["# lines"] + missed_lines + ["# branches"] + missed_branches) + "\n")
    print(f"{'file':32} {'lines':>13} {'branches':>13}")
    for path in sorted(set(per_file) | set(branch)):
        lines, arms = per_file[path], branch[path]
        print(f"{path:32} {percent(*lines):6.1f}% {lines[1]:5} {percent(*arms):6.1f}% {arms[1]:5}")
    line_hit = sum(value[0] for value in per_file.values())
    line_total = sum(value[1] for value in per_file.values())
    arm_hit = sum(value[0] for value in branch.values())
    arm_total = sum(value[1] for value in branch.values())
    line_figure = percent(line_hit, line_total)
    branch_figure = percent(arm_hit, arm_total)
    print(f"excluded points: {excluded}, missed lines and branches listed in {report}")

    # COVER POINTS
    bins = 0
    for group in arguments.groups.split():
        if group not in groups:
            fail(errors, f"covergroup {group} has no data")
    for group in sorted(groups):
        for name, count in sorted(groups[group].items()):
            bins += 1
            if not count:
                fail(errors, f"cover point missed: {name}")
    print(f"cover points: {bins} bins in {len(groups)} covergroups")

    print(f"line coverage: {line_hit}/{line_total} = {line_figure:.1f}% (least {arguments.lines:g}%)")
    print(f"branch coverage: {arm_hit}/{arm_total} = {branch_figure:.1f}% (least {arguments.branches:g}%)")
    if line_figure < arguments.lines:
        fail(errors, f"line coverage {line_figure:.1f}% is below {arguments.lines:g}%")
    if branch_figure < arguments.branches:
        fail(errors, f"branch coverage {branch_figure:.1f}% is below {arguments.branches:g}%")
    if errors:
        print(f"COVERAGE FAILED, {len(errors)} errors")
        return 1
    print("COVERAGE PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
