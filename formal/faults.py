"""Apply each planted fault of a table to a copy of the tree and check that its proof fails."""
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

TIMEOUT = 900


def plant(tree, row):
    path = tree / row["file"]
    lines = path.read_text().split("\n")
    seen = 0
    for index, line in enumerate(lines):
        if line == row["old"]:
            seen += 1
            if seen == row["occurrence"]:
                lines[index] = row["new"]
                path.write_text("\n".join(lines))
                return True
    return False


def run(row, work):
    tree = work / row["id"]
    shutil.rmtree(tree, ignore_errors=True)
    tree.mkdir(parents=True)
    for folder in ("rtl", "formal", "dv/check"):
        shutil.copytree(folder, tree / folder)
    if not plant(tree, row):
        return row, "not planted"
    harness, task = row["proof"].split(".")
    try:
        result = subprocess.run(
            ["sby", "-f", f"formal/{harness}.sby", task, "-d", "run"],
            cwd=tree, capture_output=True, text=True, timeout=TIMEOUT)
    except subprocess.TimeoutExpired:
        return row, "timed out"
    done = [line for line in result.stdout.splitlines() if "DONE" in line]
    verdict = done[-1].split("DONE")[1].strip() if done else "no verdict"
    return row, verdict


def main():
    # Row ids after the table and the work folder run those rows only
    table, work, only = Path(sys.argv[1]), Path(sys.argv[2]), set(sys.argv[3:])
    rows = []
    for line in table.read_text().splitlines():
        if not line or line.startswith("#"):
            continue
        ident, file, occurrence, old, new, proof, fault = line.split("\t")
        if only and ident not in only:
            continue
        rows.append({"id": ident, "file": file, "occurrence": int(occurrence), "old": old,
                     "new": new, "proof": proof, "fault": fault})
    missing = only - {row["id"] for row in rows}
    if missing:
        sys.exit(f"no such rows: {' '.join(sorted(missing))}")
    caught = 0
    with ThreadPoolExecutor(max_workers=2) as pool:
        for row, verdict in pool.map(lambda row: run(row, work), rows):
            # An undecided proof shows no counterexample, so it does not count as caught
            ok = verdict.startswith("(FAIL")
            caught += ok
            print(f"{row['id']} {row['proof']:<18} {'caught' if ok else 'MISSED'} {verdict}: {row['fault']}")
    print(f"{caught} of {len(rows)} planted faults caught")
    sys.exit(0 if caught == len(rows) else 1)


if __name__ == "__main__":
    main()
