"""Coverage gate: RTL lines and branches from a Verilator lcov file, cover points from its data file.

Usage: coverage.py LCOV_INFO COVERAGE_DAT EXCLUSIONS
       coverage.py --relocate EXCLUSIONS

Prints lines and branches per RTL file and in total, both before and after the exclusions,
then every cover point with its hit count, and exits 1 when lines or branches are below
90%, a cover point has no hit, or an exclusion is malformed, has no reason or no longer
matches its source line. With --relocate it moves each exclusion whose text has moved to the
nearest line within 60 that reads it, and lists the exclusions it cannot place.
"""
import re
import sys
from collections import defaultdict
from pathlib import Path

TARGET = 90.0
KINDS = ("line", "branch")
EXCLUSION = re.compile(r"^(?P<file>\S+):(?P<line>\d+)\s*\|\s*(?P<kind>\w+)\s*\|(?P<text>[^|]*)\|(?P<reason>.*)$")


def read_lcov(path):
    """Line and branch hit counts per source file, counted the way verilator_coverage writes them."""
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for text in Path(path).read_text().splitlines():
        text = text.strip()
        if text.startswith("SF:"):
            source = text[3:]
        elif text.startswith("DA:"):
            line, hits = text[3:].split(",")[:2]
            lines[source][int(line)] = max(lines[source].get(int(line), 0), int(hits))
        elif text.startswith("BRDA:"):
            line, block, branch, hits = text[5:].split(",")
            key = (int(line), block, branch, len(branches[source]))
            branches[source][key] = 0 if hits == "-" else int(hits)
    return lines, branches


def read_points(path):
    """Cover properties and covergroup bins of the data file, name to hit count."""
    points = {}
    record = re.compile(r"^C '(.*)' (\d+)$")
    for text in Path(path).read_text(errors="replace").splitlines():
        match = record.match(text)
        if not match:
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        kind = fields.get("t")
        if kind == "user":
            module = fields.get("page", "").split("/")[-1]
            name = f"{module}.{fields.get('o', '?')}"
        elif kind == "covergroup":
            name = fields.get("h", "?")
        else:
            continue
        points[name] = points.get(name, 0) + int(match.group(2))
    return points


def read_exclusions(path, root):
    """Exclusions as (file, line, kind), and the faults found in the file."""
    excluded = []
    faults = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        match = EXCLUSION.match(text.strip())
        where = f"{path}:{number}"
        if not match:
            faults.append(f"{where}: not of the form FILE:LINE | KIND | TEXT | REASON")
            continue
        source, line, kind = match["file"], int(match["line"]), match["kind"]
        expected, reason = match["text"].strip(), match["reason"].strip()
        if kind not in KINDS:
            faults.append(f"{where}: kind {kind} is not one of {', '.join(KINDS)}")
            continue
        if len(reason.split()) < 3:
            faults.append(f"{where}: no written reason")
            continue
        file_lines = (root / source).read_text().splitlines() if (root / source).exists() else []
        if line > len(file_lines) or not expected or expected not in file_lines[line - 1]:
            faults.append(f"{where}: {source}:{line} no longer reads '{expected}'")
            continue
        excluded.append((source, line, kind))
    return excluded, faults


def relocate(path, root, reach=60):
    """Move exclusions to the nearest line that still reads their text. Returns the count left unplaced."""
    rows = Path(path).read_text().splitlines()
    unplaced = 0
    for index, text in enumerate(rows):
        match = EXCLUSION.match(text.strip())
        if not match:
            continue
        source, line, expected = match["file"], int(match["line"]), match["text"].strip()
        file_lines = (root / source).read_text().splitlines() if (root / source).exists() else []
        if line <= len(file_lines) and expected and expected in file_lines[line - 1]:
            continue
        near = [n for n in range(max(1, line - reach), min(len(file_lines), line + reach) + 1)
                if expected in file_lines[n - 1]]
        if not near:
            print(f"not placed: {source}:{line} '{expected}'")
            unplaced += 1
            continue
        moved = min(near, key=lambda n: abs(n - line))
        rows[index] = text.replace(f"{source}:{line} ", f"{source}:{moved} ", 1)
        print(f"moved: {source}:{line} to {moved}")
    Path(path).write_text("\n".join(rows) + "\n")
    return unplaced


def percent(hit, total):
    return 100.0 * hit / total if total else 0.0


def main():
    if sys.argv[1:2] == ["--relocate"]:
        return 1 if relocate(sys.argv[2], Path.cwd()) else 0
    info, data, exclusions = sys.argv[1:4]
    lines, branches = read_lcov(info)
    points = read_points(data)
    excluded, faults = read_exclusions(exclusions, Path.cwd())

    # Exclusions that match no coverage point are stale too
    drop_lines = set()
    drop_branches = set()
    for source, line, kind in excluded:
        has_branch = any(key[0] == line for key in branches.get(source, {}))
        if kind == "line":
            if line not in lines.get(source, {}):
                faults.append(f"exclusion {source}:{line} line: no line coverage point there")
            drop_lines.add((source, line))
            drop_branches.add((source, line))
        elif not has_branch:
            faults.append(f"exclusion {source}:{line} branch: no branch coverage point there")
        else:
            drop_branches.add((source, line))

    total = [0, 0, 0, 0]
    kept = [0, 0, 0, 0]
    print(f"{'file':40} {'lines':>12} {'branches':>12}")
    for source in sorted(lines):
        if not source.startswith("rtl/"):
            continue
        line_hits = lines[source]
        branch_hits = branches[source]
        counts = [sum(1 for hits in line_hits.values() if hits), len(line_hits),
                  sum(1 for hits in branch_hits.values() if hits), len(branch_hits)]
        total = [a + b for a, b in zip(total, counts)]
        line_kept = [hits for line, hits in line_hits.items() if (source, line) not in drop_lines]
        branch_kept = [hits for key, hits in branch_hits.items() if (source, key[0]) not in drop_branches]
        kept = [a + b for a, b in zip(kept, [sum(1 for hits in line_kept if hits), len(line_kept),
                                              sum(1 for hits in branch_kept if hits), len(branch_kept)])]
        print(f"{source:40} {counts[0]:5}/{counts[1]:<6} {counts[2]:5}/{counts[3]:<6}")
        for line, hits in sorted(line_hits.items()):
            if not hits and (source, line) not in drop_lines:
                print(f"  line not hit: {source}:{line}")
        for key, hits in sorted(branch_hits.items()):
            if not hits and (source, key[0]) not in drop_branches:
                print(f"  branch not hit: {source}:{key[0]} ({key[1]}, {key[2]})")

    failed = False
    if not total[1]:
        print("no RTL coverage data")
        failed = True
    print(f"before exclusions: line coverage {percent(total[0], total[1]):.1f}% ({total[0]}/{total[1]}), "
          f"branch coverage {percent(total[2], total[3]):.1f}% ({total[2]}/{total[3]})")
    line_figure = percent(kept[0], kept[1])
    branch_figure = percent(kept[2], kept[3])
    print(f"line coverage {line_figure:.1f}% ({kept[0]}/{kept[1]}), "
          f"branch coverage {branch_figure:.1f}% ({kept[2]}/{kept[3]}), "
          f"{len(excluded)} exclusions, target {TARGET:.0f}% each")
    if line_figure < TARGET:
        print(f"FAIL line coverage below {TARGET:.0f}%")
        failed = True
    if branch_figure < TARGET:
        print(f"FAIL branch coverage below {TARGET:.0f}%")
        failed = True

    print(f"{'cover point':64} {'hits':>10}")
    for name in sorted(points):
        print(f"{name:64} {points[name]:10}")
    missed = sorted(name for name, hits in points.items() if not hits)
    if not points:
        print("FAIL no cover points in the data")
        failed = True
    for name in missed:
        print(f"FAIL cover point not hit: {name}")
    if missed:
        failed = True
    print(f"{len(points) - len(missed)} of {len(points)} cover points hit")

    for fault in faults:
        print(f"FAIL {fault}")
    if faults:
        failed = True
    print("coverage: fail" if failed else "coverage: pass")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
