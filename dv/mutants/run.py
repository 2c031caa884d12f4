#!/usr/bin/env python3
"""Plant each mutant of the table in a copy of the work tree and run its test."""

import argparse
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
TABLE = HERE / "mutants.tsv"
WAIVERS = HERE / "waivers.tsv"
REMOVED = HERE / "removed.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "test", "class"]
RESULT_COLUMNS = ["id", "unit", "test", "class", "outcome", "detail"]
MAX_WAIVERS = 2

# outcomes that count toward the summary, in its order
KILLED = "killed"
SURVIVED = "survived"
NOT_BUILT = "not built"
TIMEOUT = "timeout"
EQUIVALENT = "equivalent"
LINE_GONE = "line gone"
NO_BASELINE = "no baseline"


def read_rows(path, columns):
    rows = []
    if not path.exists():
        return rows
    for line in path.read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields == columns:
            continue
        rows.append(dict(zip(columns, fields)))
    return rows


def read_waivers(path=WAIVERS):
    waivers = {}
    for row in read_rows(path, ["id", "reason"]):
        if not row.get("reason", "").strip():
            sys.exit(f"{path.name}: {row['id']} has no reason")
        waivers[row["id"]] = row["reason"].strip()
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"{path.name}: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


# folder of the top-level tests, file list and testbench of each block that runs them
TOP_LEVEL = {
    "pvf": ("dv/pvf", "lpw_pvf.f", "pvf_top"),
    "jet": ("dv/jet", "lpw_jet.f", "jet_top"),
    "tau": ("dv/tau", "lpw_tau.f", "tau_top"),
}


def top_block(test):
    """The block of a top-level test, such as pvf for dv/pvf/pvf_mixed, or None for a unit test."""
    folder = Path(test).parent.as_posix()
    return next((block for block, (place, _, _) in TOP_LEVEL.items() if place == folder), None)


def top_level(test):
    """The name of a top-level test, such as pvf_mixed for dv/pvf/pvf_mixed, or None."""
    return Path(test).name if top_block(test) else None


def copy_tree(destination, test):
    """Copy the work tree without build output, version control, other units' tests or the
    models' self-tests, which read no RTL.

    A top-level test keeps only its own line of its block's tests.txt.
    """
    if destination.exists():
        shutil.rmtree(destination)
    top_ignore = {"build", ".git"}

    def ignore(directory, names):
        here = Path(directory)
        if here == ROOT:
            return [name for name in names if name in top_ignore]
        if here == ROOT / "dv" / "unit":
            return [name for name in names if name != test and (here / name).is_dir()]
        if here == ROOT / "dv" / "model":
            return [name for name in names if re.fullmatch(r"test_\w+\.py", name) or name == "__pycache__"]
        return [name for name in names if name == "__pycache__"]

    shutil.copytree(ROOT, destination, ignore=ignore, symlinks=True)
    name = top_level(test)
    if name:
        tests = destination / TOP_LEVEL[top_block(test)][0] / "tests.txt"
        kept = [line for line in tests.read_text().splitlines() if line.split()[:1] == [name]]
        tests.write_text("".join(line + "\n" for line in kept))


def locate(lines, number, old):
    """The index of the old text, at its recorded line or at the nearest exact match."""
    index = number - 1
    if 0 <= index < len(lines) and lines[index].strip() == old:
        return index
    matches = [i for i, line in enumerate(lines) if line.strip() == old]
    if not matches:
        return None
    return min(matches, key=lambda i: abs(i - index))


def plant(copy, row):
    path = copy / row["file"]
    if not path.exists():
        return None, f"{row['file']} is gone"
    lines = path.read_text().split("\n")
    index = locate(lines, int(row["line"]), row["old"])
    if index is None:
        return None, f"old text not found in {row['file']}"
    line = lines[index]
    indent = line[:len(line) - len(line.lstrip())]
    lines[index] = indent + row["new"]
    path.write_text("\n".join(lines))
    moved = "" if index + 1 == int(row["line"]) else f"found at line {index + 1}"
    return index + 1, moved


def rtl_files(copy, test):
    """The design files of a test's file list, for the elaboration check."""
    files = []
    block = top_block(test)
    source = copy / "rtl" / TOP_LEVEL[block][1] if block else copy / "dv" / "unit" / Path(test).name / "tb.f"
    for entry in source.read_text().split():
        if entry.startswith("rtl/") and entry.endswith((".sv", ".v")):
            files.append(entry)
    return files


def elaborates(copy, test):
    files = rtl_files(copy, test)
    result = subprocess.run(["slang", "--quiet", "--error-limit", "5"] + files, cwd=copy,
                            capture_output=True, text=True)
    return result.returncode == 0, first_failure(result.stdout + result.stderr, "error")


def run_test(copy, test, seeds, timeout):
    """Run one test in a copy and return its outcome and a detail."""
    environment = dict(os.environ, KNOWN_FAILURES=os.devnull)
    name = top_level(test)
    block = top_block(test)
    if name:
        # a top-level test runs once, on the seed of its line
        command = ["make", "--no-print-directory", "-C", str(copy), "test-top", f"TEST_BLOCKS={block}", "JOBS=1",
                   f"TEST_TIMEOUT={timeout}"]
        seeds = "top"
    else:
        # the copy holds only the row's unit test, so naming every block runs that test alone
        command = ["make", "--no-print-directory", "-C", str(copy), "test-unit", f"UNIT_SEEDS={seeds}",
                   "TEST_BLOCKS=lpw pvf jet tau", "JOBS=1", f"TEST_TIMEOUT={timeout}"]
    try:
        subprocess.run(command, env=environment, capture_output=True, text=True, timeout=timeout + 120)
    except subprocess.TimeoutExpired:
        return TIMEOUT, f"make ran past {timeout + 120} s"

    # a testbench that printed anything has been built and has run
    bench = TOP_LEVEL[block][2] if name else test
    ran = re.compile(rf"\btb_{bench}(:|\.(?!sv\b)\w)")
    outcomes = []
    for seed in seeds.split():
        pattern = f"*/{name}/result" if name else f"*/unit.{test}.{seed}/result"
        results = list((copy / "build" / "test").glob(pattern))
        if not results:
            outcomes.append((NOT_BUILT, f"seed {seed}: no result"))
            continue
        verdict = results[0].read_text().strip()
        log = results[0].parent / "sim.log"
        log_text = log.read_text(errors="replace") if log.exists() else ""
        if verdict == "pass":
            outcomes.append((SURVIVED, f"seed {seed}: pass"))
        elif verdict.startswith("fail timeout"):
            outcomes.append((TIMEOUT, f"seed {seed}: {verdict[5:]}"))
        elif not ran.search(log_text):
            outcomes.append((NOT_BUILT, f"seed {seed}: does not compile, {first_failure(log_text, verdict)}"))
        else:
            where = first_failure(log_text, verdict)
            if where.startswith("rtl/"):
                where = f"assertion at {where}"
            outcomes.append((KILLED, f"seed {seed}: {where}"))

    for outcome in (KILLED, NOT_BUILT, TIMEOUT, SURVIVED):
        details = [detail for found, detail in outcomes if found == outcome]
        if details:
            return outcome, "; ".join(details)
    return NOT_BUILT, "no seeds"


def first_failure(log_text, verdict):
    """The first failure in a test log, told by its source line and the testbench's own words."""
    for line in log_text.splitlines():
        if "warning" in line.lower() or not re.search(r"error|fatal|fail", line, re.IGNORECASE):
            continue
        found = re.search(r"\b((?:rtl|dv)/[\w/.]+\.s?v):(\d+):\s*(.*)", line)
        if not found:
            continue
        path, number, message = found.groups()
        if path.startswith("rtl/"):
            return f"{path}:{number}"
        return f"{path}:{number}: {message.strip()[:160]}"
    return verdict


def test_key(row):
    """A unit test by its folder name, a top-level test by its path."""
    return row["test"] if top_level(row["test"]) else Path(row["test"]).name


def run_row(row, args, baselines):
    test = test_key(row)
    if not baselines.get(test, (False,))[0]:
        return NO_BASELINE, f"{row['test']} fails or is missing without the mutant"
    copy = args.build / row["id"]
    copy_tree(copy, test)
    line, note = plant(copy, row)
    if line is None:
        return LINE_GONE, note
    built, message = elaborates(copy, test)
    if not built:
        return NOT_BUILT, f"does not elaborate, {message}"
    outcome, detail = run_test(copy, test, args.seeds, args.timeout)
    if outcome == KILLED and not args.keep:
        shutil.rmtree(copy, ignore_errors=True)
    return outcome, "; ".join(part for part in (note, detail) if part)


def baseline(test, args):
    """Run a test on an unchanged copy, so that a failure is known to come from the mutant."""
    name = top_level(test)
    if name:
        tests = Path(TOP_LEVEL[top_block(test)][0]) / "tests.txt"
        listed = [line.split()[:1] for line in (ROOT / tests).read_text().splitlines()]
        if [name] not in listed:
            return False, f"{name} is not in {tests.as_posix()}"
    elif not (ROOT / "dv" / "unit" / test / "tb.f").exists():
        return False, "no tb.f"
    copy = args.build / f"baseline-{name or test}"
    copy_tree(copy, test)
    built, message = elaborates(copy, test)
    if not built:
        return False, message
    outcome, detail = run_test(copy, test, args.seeds, args.timeout)
    return outcome == SURVIVED, detail


def write_results(path, outcomes, rows):
    previous = {row["id"]: row for row in read_rows(path, RESULT_COLUMNS)}
    lines = ["# generated by dv/mutants/run.py from mutants.tsv, one line a mutant; do not edit",
             "\t".join(RESULT_COLUMNS)]
    for row in rows:
        if row["id"] in outcomes:
            outcome, detail = outcomes[row["id"]]
            entry = {"id": row["id"], "unit": row["unit"], "test": row["test"], "class": row["class"],
                     "outcome": outcome, "detail": detail.replace("\t", " ")}
        elif row["id"] in previous:
            entry = previous[row["id"]]
        else:
            continue
        lines.append("\t".join(entry[column] for column in RESULT_COLUMNS))
    path.parent.mkdir(parents=True, exist_ok=True)
    path.write_text("\n".join(lines) + "\n")


def prune(table, removed_path, outcomes):
    """Take rows that do not build or whose line is gone out of the table, with a note."""
    leaving = {key: value for key, value in outcomes.items() if value[0] in (NOT_BUILT, LINE_GONE)}
    if not leaving:
        return
    kept = []
    removed = []
    for line in table.read_text().splitlines():
        fields = line.split("\t")
        if fields[0] in leaving and len(fields) == len(COLUMNS):
            outcome, detail = leaving[fields[0]]
            removed.append("\t".join(fields + [f"{outcome}: {detail}".replace("\t", " ")]))
        else:
            kept.append(line)
    table.write_text("\n".join(kept) + "\n")
    if not removed_path.exists():
        heading = f"# rows taken out of {table.name} because they did not build or their line is gone"
        removed_path.write_text(heading + "\n" + "\t".join(COLUMNS + ["reason"]) + "\n")
    with removed_path.open("a") as notes:
        notes.write("".join(entry + "\n" for entry in removed))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids, all rows if none")
    parser.add_argument("--tests", default="", help="unit tests to take, such as 'alpha stats'")
    parser.add_argument("--units", default="", help="units to take, such as 'egress control'")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--seeds", default="1")
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit of one test, s")
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--block", default="lpw", choices=["lpw", "pvf", "jet", "tau"],
                        help="the block whose table runs, lpw, pvf, jet or tau")
    parser.add_argument("--table", type=Path, default=None)
    parser.add_argument("--results", type=Path, default=None)
    parser.add_argument("--keep", action="store_true", help="keep the copies of killed mutants")
    parser.add_argument("--prune", action="store_true", help="take rows that do not build out of the table")
    args = parser.parse_args()
    args.build = args.build.resolve()
    stem = "" if args.block == "lpw" else f"{args.block}_"
    args.table = args.table or HERE / f"{stem}mutants.tsv"
    args.results = args.results or args.build / f"{stem}results.tsv"

    rows = read_rows(args.table, COLUMNS)
    tests = set(args.tests.replace(",", " ").split())
    units = set(args.units.replace(",", " ").split())
    chosen = [row for row in rows
              if (not args.ids or row["id"] in args.ids)
              and (not tests or Path(row["test"]).name in tests or row["test"] in tests)
              and (not units or row["unit"] in units)]
    if not chosen:
        sys.exit("no mutants chosen")
    waivers = read_waivers(HERE / f"{stem}waivers.tsv")
    args.build.mkdir(parents=True, exist_ok=True)

    needed = sorted({test_key(row) for row in chosen})
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        baselines = dict(zip(needed, pool.map(lambda test: baseline(test, args), needed)))
    for test, (passed, detail) in baselines.items():
        if not passed:
            print(f"baseline {test} fails, its mutants are not run: {detail}")

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(lambda row: run_row(row, args, baselines), chosen))
    outcomes = {row["id"]: result for row, result in zip(chosen, results)}

    # a survivor with a claim of equivalence counts once its proof passes
    import prove
    claims = prove.read_claims(prove.claims_file(args.block))
    claimed = [row for row in chosen if outcomes[row["id"]][0] == SURVIVED and row["id"] in claims]
    share = max(1, args.jobs // max(1, len(claimed)))
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        proofs = list(pool.map(lambda row: prove.prove(row, claims[row["id"]], args.build, share), claimed))
    for row, (proved, detail) in zip(claimed, proofs):
        outcomes[row["id"]] = (EQUIVALENT if proved else SURVIVED, detail)
    results = [outcomes[row["id"]] for row in chosen]

    for row in chosen:
        outcome, detail = outcomes[row["id"]]
        waived = " (waived)" if outcome == SURVIVED and row["id"] in waivers else ""
        print(f"{row['id']}  {row['unit']:<10}  {outcome}{waived}  {detail}")
    write_results(args.results, outcomes, rows)
    if args.prune:
        prune(args.table, HERE / f"{stem}{REMOVED.name}", outcomes)

    count = {name: sum(1 for outcome, _ in results if outcome == name)
             for name in (KILLED, SURVIVED, EQUIVALENT, NOT_BUILT, TIMEOUT, LINE_GONE, NO_BASELINE)}
    print(f"{count[KILLED]} killed, {count[SURVIVED]} survived")
    print(f"{count[EQUIVALENT]} survived and proved equivalent")
    print(f"{count[NOT_BUILT]} not built, {count[TIMEOUT]} timeout, {count[LINE_GONE]} line gone, "
          f"{count[NO_BASELINE]} without a passing baseline")
    unwaived = [row["id"] for row in chosen
                if outcomes[row["id"]][0] == SURVIVED and row["id"] not in waivers]
    if unwaived:
        print(f"survivors without a waiver: {' '.join(unwaived)}")
    failed = unwaived or count[NO_BASELINE] or count[TIMEOUT]
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
