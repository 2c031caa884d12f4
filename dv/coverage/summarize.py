#!/usr/bin/env python3

import argparse
import re
import shutil
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

GOAL = 90.0
MEASURED_DIR = "rtl"
# line and branch take every point of that kind, an arm name takes that arm whole
KINDS = {"line", "branch", "if", "else", "cond_then", "cond_else", "case"}
COVER_LINE = re.compile(r"^cover: (\S+) (\d+)\s*$")

# the block's RTL files, set by main from its file list
MEASURED = set()


class Failure(Exception):
    pass


def read_points(path):
    """Coverage points of one .dat file as (fields, count) pairs."""
    points = []
    text = path.read_text(errors="replace").splitlines()
    if not text or not text[0].startswith("# SystemC::Coverage"):
        raise Failure(f"{path}: not a coverage data file")
    for number, line in enumerate(text[1:], start=2):
        match = re.match(r"^C '(.*)' (\d+)$", line)
        if not match:
            raise Failure(f"{path}:{number}: line not understood")
        fields = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            fields[key] = value
        points.append((fields, int(match.group(2))))
    return points


def measured(file_name):
    return file_name in MEASURED


def read_filelist(path, left_out):
    """RTL files of a file list, in the top folder of the RTL, less those left out"""
    files = set()
    for line in path.read_text().splitlines():
        line = line.strip()
        if not line or line.startswith("//") or line.startswith("+") or line.startswith("-"):
            continue
        source = Path(line)
        if source.parent.as_posix() == MEASURED_DIR and source.suffix == ".sv":
            if not source.is_file():
                raise Failure(f"{path}: no file {line}")
            files.add(line)
    if not files:
        raise Failure(f"{path}: no RTL files listed")
    return files - set(left_out)


def span_lines(text):
    lines = set()
    for part in text.split(","):
        if not part:
            continue
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    """One exclusion a line: file, line or first-last, kinds, "source text", reason.
    Only those on the block's files are kept."""
    exclusions = []
    for number, line in enumerate(path.read_text().splitlines(), start=1):
        if not line.strip():
            continue
        if not Path(line.split()[0]).is_file():
            raise Failure(f"{path}:{number}: no file {line.split()[0]}")
        if not measured(line.split()[0]):
            continue
        match = re.fullmatch(r'(\S+)\s+(\d+)(?:-(\d+))?\s+(\S+)\s+"([^"]+)"\s+(\S.*)', line)
        if not match:
            raise Failure(f'{path}:{number}: needs file, lines, kinds, "source text" and a reason')
        file_name, first, last, kind, anchor, reason = match.groups()
        kinds = set(kind.split(","))
        if not kinds <= KINDS:
            raise Failure(f"{path}:{number}: kinds are {', '.join(sorted(KINDS))}")
        source = Path(file_name)
        if not source.is_file():
            raise Failure(f"{path}:{number}: no file {file_name}")
        source_lines = source.read_text().splitlines()
        first = int(first)
        if first > len(source_lines) or " ".join(anchor.split()) not in " ".join(
                source_lines[first - 1].split()):
            raise Failure(f"{path}:{number}: {file_name}:{first} no longer reads '{anchor}'")
        exclusions.append({
            "where": f"{path}:{number}",
            "file": file_name,
            "first": first,
            "last": int(last or first),
            "kinds": kinds,
            "reason": reason,
            "used": 0,
            "hit": 0,
        })
    return exclusions


def kind_of(fields):
    """Line, branch or both: a case item is a line and also a branch."""
    kind = fields.get("t")
    if kind == "line" and fields.get("o") == "case":
        return {"line", "branch"}
    if kind in ("line", "branch"):
        return {kind}
    return set()


def collect(points, exclusions):
    """Points of the measured files merged over instances, after exclusions."""
    merged = {}
    for fields, count in points:
        file_name = fields.get("f", "")
        if not measured(file_name):
            continue
        kinds = kind_of(fields)
        if not kinds:
            continue
        key = (file_name, int(fields["l"]), int(fields.get("n", 0)), fields.get("o", ""),
               fields.get("t"))
        entry = merged.setdefault(key, {
            "kinds": kinds,
            "span": span_lines(fields.get("S", "")) or {int(fields["l"])},
            "count": 0,
        })
        entry["count"] += count

    kept = {}
    for key, entry in merged.items():
        file_name, line = key[0], key[1]
        kinds = set(entry["kinds"])
        for exclusion in exclusions:
            if exclusion["file"] == file_name and exclusion["first"] <= line <= exclusion["last"]:
                if key[3] in exclusion["kinds"]:
                    hit = set(kinds)
                else:
                    hit = kinds & exclusion["kinds"]
                if hit:
                    exclusion["used"] += 1
                    exclusion["hit"] += entry["count"] > 0
                    kinds -= hit
        if kinds:
            kept[key] = dict(entry, kinds=kinds)
    return merged, kept


def tally(kept):
    """Per file: lines and branches, found and hit, and the missed items."""
    table = defaultdict(lambda: {"lines": {}, "branches": [0, 0], "missed": []})
    for (file_name, line, column, comment, _), entry in sorted(kept.items()):
        row = table[file_name]
        if "line" in entry["kinds"]:
            for number in entry["span"]:
                row["lines"][number] = row["lines"].get(number, True) and entry["count"] > 0
        if "branch" in entry["kinds"]:
            row["branches"][0] += 1
            row["branches"][1] += entry["count"] > 0
        if entry["count"] == 0:
            kinds = ",".join(sorted(entry["kinds"]))
            row["missed"].append(f"{file_name}:{line}:{column} {kinds} {comment}")
    return table


def percent(hit, found):
    return 100.0 * hit / found if found else 100.0


def cover_points(plan_path):
    """Cover point names in the first column of the plan's cover point table."""
    text = plan_path.read_text().splitlines()
    try:
        start = text.index("Cover points")
    except ValueError as error:
        raise Failure(f"{plan_path}: no 'Cover points' section") from error
    names = []
    cell = None
    cells = []
    for line in text[start + 2:]:
        if re.match(r"^[A-Za-z].*$", line) and cells:
            break
        if line.startswith("   * - "):
            cell = [line[7:]]
            cells.append(cell)
        elif line.startswith("     - "):
            cell = None
        elif cell is not None and line.startswith("       "):
            cell.append(line.strip())
    if not cells:
        raise Failure(f"{plan_path}: cover point table not found")
    for cell in cells[1:]:
        text_cell = " ".join(cell)
        for first, last in re.findall(r"``(\w+?_\d+)`` to ``(\w+?_\d+)``", text_cell):
            stem, low = first.rsplit("_", 1)
            stem_last, high = last.rsplit("_", 1)
            if stem != stem_last:
                raise Failure(f"{plan_path}: range '{first} to {last}' not understood")
            names += [f"{stem}_{i}" for i in range(int(low), int(high) + 1)]
        text_cell = re.sub(r"``\w+`` to ``\w+``", "", text_cell)
        names += re.findall(r"``(\w+)``", text_cell)
    if not names:
        raise Failure(f"{plan_path}: no cover point names in the table")
    return names


def read_cover_counts(run_dir, tests, top):
    summary_line = re.compile(rf"^{re.escape(top)}: \d+ passed, \d+ failed")
    counts = defaultdict(int)
    problems = []
    for test in tests:
        log = run_dir / test / "sim.log"
        if not log.is_file():
            problems.append(f"{test}: no log {log}")
            continue
        found = 0
        summary = False
        for line in log.read_text(errors="replace").splitlines():
            match = COVER_LINE.match(line)
            if match:
                counts[match.group(1)] += int(match.group(2))
                found += 1
            elif line.startswith("cover:"):
                problems.append(f"{test}: cover line not understood: {line}")
            summary = summary or bool(summary_line.match(line))
        if found == 0 or not summary:
            problems.append(f"{test}: no cover counts or summary line in {log}")
    return counts, problems


def plan_rows(run_dir):
    plan = run_dir / "plan.txt"
    if not plan.is_file() or not plan.read_text().strip():
        raise Failure(f"{plan}: no test plan, so the tests did not run")
    rows = [line.split("\t") for line in plan.read_text().splitlines() if line]
    return [(row[0], row[2]) for row in rows]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--run", type=Path, required=True, help="folder of the test run")
    parser.add_argument("--out", type=Path, required=True, help="folder of the reports")
    parser.add_argument("--exclusions", type=Path, default=Path("dv/coverage/exclusions.txt"))
    parser.add_argument("--plan", type=Path, required=True,
                        help="verification plan with the cover point table")
    parser.add_argument("--filelist", type=Path, required=True, help="file list of the block")
    parser.add_argument("--left-out", nargs="*", default=[],
                        help="listed files that are not measured, such as a generated table")
    parser.add_argument("--tests", required=True,
                        help="regular expression of the testbench tops whose tests are merged")
    parser.add_argument("--top", required=True, help="top-level testbench of the cover points")
    args = parser.parse_args()
    MEASURED.update(read_filelist(args.filelist, args.left_out))
    args.out.mkdir(parents=True, exist_ok=True)
    failed = []
    skipped = []

    # merge of every test of the block that passed
    tests = [(name, top) for name, top in plan_rows(args.run)
             if re.fullmatch(args.tests, top)]
    if not tests:
        raise Failure(f"no test of {args.run / 'plan.txt'} runs a testbench '{args.tests}'")

    inputs = []
    passed = set()
    for name, _ in tests:
        result = (args.run / name / "result")
        result = result.read_text().strip() if result.is_file() else "fail no result"
        data = args.run / name / "coverage.dat"
        if result != "pass":
            skipped.append(f"test {name}: {result}, so neither its coverage nor its cover "
                           "points are counted")
        elif not data.is_file():
            failed.append(f"test {name}: no coverage data {data}")
        else:
            inputs.append(str(data))
            passed.add(name)
    if not inputs:
        raise Failure("no coverage data to merge")
    merged_path = args.out / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged_path)] + inputs, check=True)

    # line and branch results
    exclusions = read_exclusions(args.exclusions)
    points = read_points(merged_path)
    merged, kept = collect(points, exclusions)
    for exclusion in exclusions:
        if exclusion["used"] == 0:
            failed.append(f"{exclusion['where']}: exclusion matches no coverage point")
    table = tally(kept)
    rtl_files = sorted(MEASURED)
    lines = ["file                        lines           branches"]
    total_lines = [0, 0]
    total_branches = [0, 0]
    for file_name in rtl_files:
        row = table.get(file_name, {"lines": {}, "branches": [0, 0], "missed": []})
        line_found = len(row["lines"])
        line_hit = sum(row["lines"].values())
        branch_found, branch_hit = row["branches"]
        total_lines[0] += line_found
        total_lines[1] += line_hit
        total_branches[0] += branch_found
        total_branches[1] += branch_hit
        if not any(key[0] == file_name for key in merged):
            lines.append(f"{Path(file_name).name:26}      -              -        "
                         "no procedural code")
            continue
        lines.append(f"{Path(file_name).name:26} {percent(line_hit, line_found):5.1f}% "
                     f"{line_hit:4}/{line_found:<4}  {percent(branch_hit, branch_found):5.1f}% "
                     f"{branch_hit:4}/{branch_found}")
    line_total = percent(total_lines[1], total_lines[0])
    branch_total = percent(total_branches[1], total_branches[0])
    lines.append(f"{'total':26} {line_total:5.1f}% {total_lines[1]:4}/{total_lines[0]:<4}  "
                 f"{branch_total:5.1f}% {total_branches[1]:4}/{total_branches[0]}")
    if line_total < GOAL:
        failed.append(f"line coverage {line_total:.1f}% is below {GOAL:.0f}%")
    if branch_total < GOAL:
        failed.append(f"branch coverage {branch_total:.1f}% is below {GOAL:.0f}%")

    # cover points of the test plan, from the top-level tests that passed
    top_tests = [name for name, top in tests if top == args.top and name in passed]
    if not top_tests:
        failed.append("no top-level test passed, so no cover point can be checked")
    counts, problems = read_cover_counts(args.run, top_tests, args.top)
    failed += problems
    cover_report = []
    for name in cover_points(args.plan):
        cover_report.append(f"cover {name} {counts.get(name, 0)}")
        if counts.get(name, 0) == 0:
            failed.append(f"cover point {name} was never hit")

    # reports
    excluded = [f"{e['file']} {e['first']}-{e['last']} {','.join(sorted(e['kinds']))} "
                f"{e['used']} points, {e['hit']} hit" for e in exclusions]
    # an unreachable point that was hit is shown, not failed, because the random start
    # state can reach a default arm in the instant before reset asserts
    notes = skipped + [f"{e['where']}: {e['hit']} excluded points were hit, so check its reason"
                       for e in exclusions if e["hit"]]
    missed = [item for file_name in rtl_files
              for item in table.get(file_name, {}).get("missed", [])]
    report = (lines + ["", "missed points"] + (missed or ["none"])
              + ["", "exclusions"] + excluded + [""] + cover_report
              + ["", "notes"] + (notes or ["none"]) + ["", "failures"] + (failed or ["none"]))
    (args.out / "report.txt").write_text("\n".join(report) + "\n")
    rtl_dat = args.out / "rtl.dat"
    with merged_path.open() as source, rtl_dat.open("w") as target:
        for line in source:
            match = re.search(r"\x01f\x02([^\x01]*)", line)
            if line.startswith("#") or (match and measured(match.group(1))):
                target.write(line)
    shutil.rmtree(args.out / "annotated", ignore_errors=True)
    subprocess.run(["verilator_coverage", "--annotate", str(args.out / "annotated"),
                    "--annotate-all", "--annotate-points", str(rtl_dat)],
                   check=True, stdout=subprocess.DEVNULL)

    print("\n".join(lines))
    for item in missed:
        print(f"coverage: missed {item}")
    for item in notes:
        print(f"coverage: note {item}")
    for item in failed:
        print(f"coverage: {item}")
    print(f"coverage: {'pass' if not failed else 'fail'} (report {args.out / 'report.txt'}, "
          f"annotated sources {args.out / 'annotated'})")
    return 1 if failed else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (Failure, OSError, subprocess.CalledProcessError, ValueError, KeyError) as error:
        print(f"coverage: fail ({error})")
        sys.exit(1)
