#!/usr/bin/env python3
"""Prove that a surviving mutant is equivalent to the design, with eqy."""

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
from pathlib import Path

import run

EQUIVALENT = run.HERE / "equivalent.tsv"
EQUIVALENT_COLUMNS = ["id", "parameters", "blackboxes", "unmatched", "depth", "reason"]
# the jet finder's claims also name nets whose bits are proved as one partition
JET_EQUIVALENT_COLUMNS = ["id", "parameters", "blackboxes", "unmatched", "grouped", "depth", "reason"]
# the tau and isolation engine's claims also name the module whose outputs are compared
# (- for the module of the line)
TAU_EQUIVALENT_COLUMNS = ["id", "parameters", "top", "blackboxes", "unmatched", "grouped", "depth", "reason"]
CLAIM_FILES = {"jet": ("jet_equivalent.tsv", JET_EQUIVALENT_COLUMNS),
               "tau": ("tau_equivalent.tsv", TAU_EQUIVALENT_COLUMNS)}


def claims_file(block):
    """The jet finder and the tau and isolation engine keep their claims in files of their own,
    the released blocks share one."""
    return run.HERE / CLAIM_FILES[block][0] if block in CLAIM_FILES else EQUIVALENT


def read_claims(path=EQUIVALENT):
    columns = next((columns for name, columns in CLAIM_FILES.values() if name == path.name),
                   EQUIVALENT_COLUMNS)
    return {row["id"]: row for row in run.read_rows(path, columns)}


def top_files(module):
    """The design files of the block whose top-level file list holds the module."""
    for folder, _, _ in run.TOP_LEVEL.values():
        files = run.rtl_files(run.ROOT, f"{folder}/{module}")
        if any(re.search(rf"^module\s+{module}\b", (run.ROOT / name).read_text(), re.MULTILINE)
               for name in files):
            return files
    return None


def items(field):
    return [item.strip() for item in field.split(",") if item.strip() not in ("", "-")]


def type_parameters(folder, relative, claim):
    """Give each type parameter of the claim as its default in both copies, which -G cannot set."""
    found = set()
    for side in ("gold", "gate"):
        path = folder / side / relative
        text = path.read_text()
        for item in items(claim["parameters"]):
            name, _, value = (part.strip() for part in item.partition("="))
            pattern = rf"(parameter\s+type\s+{re.escape(name)}\s*=\s*)[^,)\n]+"
            if re.search(pattern, text):
                text = re.sub(pattern, lambda match: match.group(1) + value, text)
                found.add(name)
        path.write_text(text)
    return found


def job_text(folder, top, files, claim, typed=()):
    """The eqy job: both versions synthesized without assertions, unmatched nets left to the proof.

    Unchanged submodules may be black boxes, which both versions then share.
    """
    parameters = " ".join(f"-G {item}" for item in items(claim["parameters"])
                          if item.partition("=")[0].strip() not in typed)
    blackboxes = "".join(f" --blackboxed-module {name}" for name in items(claim["blackboxes"]))
    sections = []
    for side in ("gold", "gate"):
        paths = " ".join(str(folder / side / name) for name in files)
        read = f"read_slang -D SYNTHESIS {parameters}{blackboxes} --top {top} {paths}"
        sections.append(f"[{side}]\n{read}\nprep -top {top}\n")
    unmatched = items(claim["unmatched"])
    if unmatched:
        lines = "".join(f"gold-nomatch {name}\ngate-nomatch {name}\n" for name in unmatched)
        sections.append(f"[match {top}]\n{lines}")

    # A wide register whose bits all read one shared mux, such as the jet sums' lanes, is proved
    # faster as one partition than as a partition per field.
    grouped = items(claim.get("grouped", "-"))
    if grouped:
        sections.append("[collect *]\n" + "".join(f"group {name}\n" for name in grouped))
    sections.append(f"[strategy sat]\nuse sat\ndepth {claim['depth']}\n")
    sections.append(f"[strategy sby]\nuse sby\ndepth {claim['depth']}\nengine smtbmc yices\n")
    return "\n".join(sections)


def prove(row, claim, build, jobs=1, timeout=1800):
    """Return (proved, detail) for one mutant and its claim of equivalence."""
    folder = build / "prove" / row["id"]
    top = claim.get("top", "-").strip()
    top = "" if top == "-" else top
    files = top_files(top) if top else run.rtl_files(run.ROOT, row["test"])
    if files is None:
        return False, f"no file list holds {top}"

    # a proof whose inputs have not changed since it passed is not repeated
    digest = hashlib.sha256("\t".join([row[name] for name in run.COLUMNS] + list(claim.values())).encode())
    for name in files:
        digest.update((run.ROOT / name).read_bytes())
    stamp = build / "prove" / f"{row['id']}.passed"
    if stamp.exists() and stamp.read_text() == digest.hexdigest():
        return True, f"proved equivalent (depth {claim['depth']}, inputs unchanged since the proof)"

    if folder.exists():
        shutil.rmtree(folder)
    for side in ("gold", "gate"):
        shutil.copytree(run.ROOT / "rtl", folder / side / "rtl")
    line, note = run.plant(folder / "gate", row)
    if line is None:
        return False, note
    typed = type_parameters(folder, row["file"], claim)
    module = top or re.search(r"^module\s+(\w+)", (folder / "gold" / row["file"]).read_text(),
                              re.MULTILINE).group(1)
    job = folder / "job.eqy"
    job.write_text(job_text(folder, module, files, claim, typed))
    try:
        result = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", str(folder / "work"), str(job)],
                                capture_output=True, text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False, f"no answer within {timeout} s"
    (folder / "eqy.log").write_text(result.stdout + result.stderr)
    if result.returncode == 0:
        stamp.write_text(digest.hexdigest())
        return True, f"proved equivalent ({module}, depth {claim['depth']})"
    failed = re.findall(r"Failed to prove equivalence of partition (\S+)", result.stdout)
    if not failed:
        return False, f"not proved, see {folder / 'eqy.log'}"
    more = f" and {len(failed) - 3} more" if len(failed) > 3 else ""
    return False, f"not proved: {', '.join(failed[:3])}{more}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="mutant ids, every claim if none")
    parser.add_argument("--build", type=Path, default=run.ROOT / "build" / "mutants")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--block", default="lpw", choices=["lpw", "pvf", "jet", "tau"],
                        help="the block whose table holds the mutants")
    args = parser.parse_args()

    table = run.TABLE if args.block == "lpw" else run.HERE / f"{args.block}_mutants.tsv"
    rows = {row["id"]: row for row in run.read_rows(table, run.COLUMNS)}
    claims = read_claims(claims_file(args.block))
    failed = 0
    prefix = {"lpw": "m", "pvf": "p", "jet": "j", "tau": "t"}[args.block]
    for mutant, claim in claims.items():
        if args.ids and mutant not in args.ids:
            continue
        # the claims of all blocks share one file, and each block's ids have their own letter
        if not args.ids and not re.fullmatch(rf"{prefix}\d+", mutant):
            continue
        if mutant not in rows:
            print(f"{mutant}  not in the table")
            failed += 1
            continue
        proved, detail = prove(rows[mutant], claim, args.build.resolve(), args.jobs)
        failed += not proved
        print(f"{mutant}  {detail}")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
