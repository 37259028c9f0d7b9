"""Line and branch coverage of the RTL from a Verilator lcov file, per file and in total."""
import sys
from collections import defaultdict


def main():
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for text in open(sys.argv[1]):
        text = text.strip()
        if text.startswith("SF:"):
            source = text[3:]
        elif text.startswith("DA:"):
            line, hits = text[3:].split(",")[:2]
            lines[source][line] = max(lines[source].get(line, 0), int(hits))
        elif text.startswith("BRDA:"):
            line, block, branch, hits = text[5:].split(",")
            key = (line, block, branch, len(branches[source]))
            branches[source][key] = 0 if hits == "-" else int(hits)
    total = [0, 0, 0, 0]
    print(f"{'file':40} {'lines':>12} {'branches':>12}")
    for source in sorted(lines):
        if not source.startswith("rtl/"):
            continue
        line_hit = sum(1 for hits in lines[source].values() if hits)
        branch_hit = sum(1 for hits in branches[source].values() if hits)
        counts = [line_hit, len(lines[source]), branch_hit, len(branches[source])]
        total = [a + b for a, b in zip(total, counts)]
        print(f"{source:40} {counts[0]:5}/{counts[1]:<6} {counts[2]:5}/{counts[3]:<6}")
    if not total[1]:
        print("no RTL coverage data")
        return 1
    print(f"line coverage {100 * total[0] / total[1]:.1f}% ({total[0]}/{total[1]}), "
          f"branch coverage {100 * total[2] / max(total[3], 1):.1f}% ({total[2]}/{total[3]})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
