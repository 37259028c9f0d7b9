#!/usr/bin/env python3
"""Apply mutants of the mutant table to copies of the tree and run each row's test."""
import argparse
import csv
import os
import shutil
import signal
import subprocess
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COPIED = ["rtl", "dv", "formal", "tools", "Makefile"]
MAX_WAIVERS = 2


def read_rows(table):
    lines = [line for line in Path(table).read_text().splitlines() if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def copy_tree(source, folder):
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    for name in COPIED:
        if (source / name).is_dir():
            shutil.copytree(source / name, folder / name, ignore=shutil.ignore_patterns("__pycache__"))
        else:
            shutil.copy2(source / name, folder / name)


def apply(row, folder):
    """Replace the old line by the new one, taking the match nearest the drawn line number."""
    path = folder / row["file"]
    lines = path.read_text().split("\n")
    matches = [index for index, line in enumerate(lines) if line == row["old"]]
    if not matches:
        return False
    index = min(matches, key=lambda match: abs(match + 1 - int(row["line"])))
    lines[index] = row["new"]
    path.write_text("\n".join(lines))
    return True


# Test kinds a row may name before its test, with the file list each builds
KINDS = {"top": "rtl/ltm_full.f", "unit-tl": "rtl/ltm_two_lane.f", "top-tl": "rtl/ltm_two_lane.f"}

# Logs of each kind's make target, from its test name
LOGS = {"unit": "build/unit/{}.log", "top": "build/top/{}.log", "unit-tl": "build/unit/{}.two_lane.log",
        "top-tl": "build/top-tl/{}.log"}


def split_test(test):
    """(kind, name, case) of a row's test: a unit testbench NAME, a top-level module top.NAME,
    the same on the two-lane build as unit-tl.NAME and top-tl.NAME, and any of them with .CASE
    for one cocotb test case of it."""
    parts = test.split(".")
    kind = parts[0] if parts[0] in KINDS and len(parts) > 1 else "unit"
    parts = parts[1:] if kind != "unit" else parts
    return kind, parts[0], (parts[1] if len(parts) > 1 else None)


def builds(folder, test):
    """The mutated testbench elaborates in an open front end, so a failed run is a real kill. A
    top-level test or a unit testbench without an SV top elaborates the whole design."""
    kind, name, _ = split_test(test)
    files = KINDS.get(kind, "rtl/ltm_full.f")
    if kind.startswith("unit") and (folder / "dv" / "unit" / name / f"tb_{name}.sv").exists():
        command = ["slang", "-q", "--top", f"tb_{name}", "-f", files, "-f", "dv/sim.f",
                   "-f", f"dv/unit/{name}/tb.f"]
    else:
        command = ["slang", "-q", "--top", "ltm_top", "-f", files, "-f", "dv/sim.f",
                   "-f", "dv/top/tb.f"]
    result = subprocess.run(command, cwd=folder, capture_output=True, text=True)
    return result.returncode == 0, (result.stdout + result.stderr).strip().splitlines()[:3]


def cocotb_outcome(results, case):
    """'pass' when every test case ran and passed, and the named one ran if one is named."""
    if not results.exists():
        return "no status"
    cases = list(ElementTree.parse(results).getroot().iter("testcase"))
    if not cases or (case and [item.get("name") for item in cases] != [case]):
        return "no status"
    if any(item.find("failure") is not None or item.find("error") is not None for item in cases):
        return "fail"
    return "pass" if all(item.find("skipped") is None for item in cases) else "no status"


def unit_test(folder, test, seed, timeout, venv):
    """Run the row's test in the copy: 'pass', 'fail' or 'timeout'."""
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKEOVERRIDES", "MAKELEVEL", "COCOTB_TEST_FILTER")}
    kind, name, case = split_test(test)
    results = folder / "build" / "results"
    cocotb = kind.startswith("top") or case
    status = results / (f"{kind}.{name}.xml" if cocotb else f"{kind}.{name}.status")
    if case:
        environment["COCOTB_TEST_FILTER"] = rf"\.{case}$"
    status.unlink(missing_ok=True)
    command = ["make", "-C", str(folder), f"{kind}-{name}", f"VENV={venv}", "BUILD=build", f"SEED={seed}"]
    process = subprocess.Popen(command, env=environment, stdout=subprocess.DEVNULL,
                               stderr=subprocess.DEVNULL, start_new_session=True)
    try:
        process.wait(timeout=timeout)
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.wait()
        return "timeout"
    if status.suffix == ".xml":
        return cocotb_outcome(status, case)
    return status.read_text().strip() if status.exists() else "no status"


def proved_equivalent(args, row, folder):
    """Run the row's equivalence proof, dv/mutants/<id>.eqy, against the unmutated file."""
    config = Path(__file__).with_name(f"{row['id']}.eqy")
    if not config.exists():
        return False
    (folder / "gold").mkdir(exist_ok=True)
    shutil.copy2(args.source / row["file"], folder / "gold")
    command = ["eqy", "-f", "-j", "2", "-d", "build/eqy", str(config)]
    try:
        result = subprocess.run(command, cwd=folder, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL,
                                env=dict(os.environ, TMPDIR="/tmp"), timeout=args.proof_timeout)
    except subprocess.TimeoutExpired:
        return False
    return result.returncode == 0


def reference(args, test):
    folder = args.build / f"reference.{test}"
    copy_tree(args.source, folder)
    outcome = unit_test(folder, test, args.seed, args.timeout, args.venv)
    (folder / "reference.outcome").write_text(outcome + "\n")
    print(f"reference {test}: {outcome}")
    return outcome


def test_name(row):
    return row["test"] if split_test(row["test"])[0] != "unit" else f"unit.{row['test']}"


def mutant(args, row):
    folder = args.build / row["id"]
    copy_tree(args.source, folder)
    reference_file = args.build / f"reference.{row['test']}" / "reference.outcome"
    if not reference_file.exists():
        reference(args, row["test"])
    if reference_file.read_text().strip() != "pass":
        return "reference fails, the unmutated test does not pass"
    if not apply(row, folder):
        return f"line gone, old text not found in {row['file']}"
    built, messages = builds(folder, row["test"])
    if not built:
        return "does not build: " + " | ".join(messages)
    outcome = unit_test(folder, row["test"], args.seed, args.timeout, args.venv)
    kind, name, _ = split_test(row["test"])
    log = LOGS[kind].format(name)
    if outcome == "fail":
        return f"killed by {test_name(row)}, log in {folder}/{log}"
    has_proof = Path(__file__).with_name(f"{row['id']}.eqy").exists()
    if outcome == "pass" and has_proof and not args.proofs:
        return (f"proof not run, survived {test_name(row)}; its equivalence proof "
                f"dv/mutants/{row['id']}.eqy runs with make mutant-proofs")
    if outcome == "pass" and proved_equivalent(args, row, folder):
        return f"equivalent, proved by dv/mutants/{row['id']}.eqy, survived {test_name(row)}"
    waiver = Path(__file__).with_name(f"{row['id']}.waiver")
    if outcome == "pass" and waiver.exists():
        return f"waived, survived {test_name(row)}: " + " ".join(waiver.read_text().split())
    if outcome == "pass":
        return f"survived {test_name(row)}"
    if outcome == "timeout":
        return f"timeout, undecided after {args.timeout} s"
    return f"undecided, the unit test left {outcome}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("ids", nargs="*", help="row ids, all rows when none are given")
    parser.add_argument("--table", default=Path(__file__).with_name("mutants.tsv"))
    parser.add_argument("--build", type=Path, default=ROOT / "build" / "mutants")
    parser.add_argument("--results", type=Path, help="folder of the status files")
    parser.add_argument("--source", type=Path, default=ROOT, help="tree the copies are taken from")
    parser.add_argument("--seed", default="1")
    parser.add_argument("--venv", type=Path, default=ROOT / "build" / "venv",
                        help="Python environment of the top-level tests")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock seconds per run")
    parser.add_argument("--reference", help="run the unmutated unit test of this name")
    parser.add_argument("--list", action="store_true", help="print id:test for every row")
    parser.add_argument("--proofs", action="store_true", help="run the equivalence proofs of survivors")
    parser.add_argument("--proof-timeout", type=int, default=3600, help="wall-clock seconds per proof")
    args = parser.parse_args()
    rows = read_rows(args.table)
    waivers = sorted(Path(__file__).parent.glob("M*.waiver"))
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"run.py: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")

    if args.list:
        print(" ".join(f"{row['id']}:{row['test']}" for row in rows))
        return 0
    args.build = args.build.resolve()
    args.source = args.source.resolve()
    args.venv = args.venv.resolve()
    if args.reference:
        return 0 if reference(args, args.reference) == "pass" else 1

    results = (args.results or args.build / "results").resolve()
    results.mkdir(parents=True, exist_ok=True)
    wanted = [row for row in rows if not args.ids or row["id"] in args.ids]
    missing = set(args.ids) - {row["id"] for row in rows}
    if missing:
        sys.exit(f"run.py: no rows {sorted(missing)} in {args.table}")
    for row in wanted:
        outcome = mutant(args, row)
        (results / f"mutant.{row['id']}.outcome").write_text(outcome + "\n")
        if outcome.startswith(("killed", "equivalent")):
            status = "pass"
        elif outcome.startswith(("proof not run", "waived")):
            status = "skipped"
        else:
            status = "fail"
        (results / f"mutant.{row['id']}.status").write_text(status + "\n")
        print(f"mutant {row['id']}: {outcome}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
