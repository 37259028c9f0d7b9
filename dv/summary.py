"""Collect check results and print the closing 'N passed, N failed' line."""
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def known_failures(path):
    """Test names of the Failing tests section: lines of the form ``name``: reason."""
    names = set()
    if Path(path).exists():
        lines = Path(path).read_text().splitlines()
        in_section = False
        for line, underline in zip(lines, lines[1:] + [""]):
            if underline and set(underline) <= set("-=~") and len(underline) >= len(line) > 0:
                in_section = line.strip() == "Failing tests"
                continue
            match = re.match(r"^\s*[-*]\s+``([\w.\-:]+)``", line)
            if in_section and match:
                names.add(match.group(1))
    return names


def collect(results, check):
    """Yield (name, passed) for one expected check; a missing result is a failure."""
    status = results / f"{check}.status"
    report = results / f"{check}.xml"
    if status.exists():
        text = status.read_text().strip()
        yield check, None if text == "skipped" else text == "pass"
    elif report.exists():
        try:
            cases = ElementTree.parse(report).getroot().iter("testcase")
        except ElementTree.ParseError:
            yield check, False
            return
        found = False
        for case in cases:
            found = True
            name = f"{check}.{case.get('name')}"
            if case.find("skipped") is not None:
                yield name, None
                continue
            bad = case.find("failure") is not None or case.find("error") is not None
            yield name, not bad
        if not found:
            yield check, False
    else:
        yield check, False


def print_end_times(results, checks, count=12):
    """The checks that ended last, in minutes after the run's start mark, to find the critical path."""
    start = results / "start.mark"
    if not start.exists():
        return
    ends = []
    for check in checks:
        files = [results / f"{check}.status", results / f"{check}.xml"]
        times = [path.stat().st_mtime for path in files if path.exists()]
        if times:
            ends.append((max(times) - start.stat().st_mtime, check))
    for offset, check in sorted(ends)[-count:]:
        print(f"ended {offset / 60:5.1f} min  {check}")


def main():
    results = Path(sys.argv[1])
    known = known_failures(sys.argv[2])
    passed = failed = expected = skipped = 0
    for check in sys.argv[3:]:
        for name, ok in collect(results, check):
            if ok is None:
                skipped += 1
                print(f"SKIPPED {name}")
            elif ok:
                passed += 1
                if name in known:
                    print(f"PASS (listed as known issue) {name}")
            elif name in known:
                expected += 1
                print(f"KNOWN FAIL {name}")
            else:
                failed += 1
                print(f"FAIL {name}")
    print_end_times(results, sys.argv[3:])
    if expected:
        print(f"{expected} known failures, listed in the known-issues list")
    line = f"{passed} passed, {failed} failed"
    if skipped:
        line += f", {skipped} skipped"
    print(line)
    (results / "summary.txt").write_text(line + "\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
