"""Mark a cocotb test failed when the simulator reported an error while it ran.

A failed concurrent assertion is printed by the simulator and does not reach cocotb, so
the log is read in order: every error line belongs to the test running at that point.
"""
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

RUNNING = re.compile(r"running (\S+) \(\d+/\d+\)")
ERROR = re.compile(r"^\s*%?error\b", re.IGNORECASE)


def errors_by_test(log_path):
    errors = {}
    current = None
    for line in Path(log_path).read_text(errors="replace").splitlines():
        match = RUNNING.search(line)
        if match:
            current = match.group(1)
        elif ERROR.match(line):
            errors.setdefault(current, []).append(line.strip())
    return errors


def main():
    log_path, results_path = sys.argv[1], Path(sys.argv[2])
    errors = errors_by_test(log_path)
    if not errors or not results_path.exists():
        return 0
    tree = ElementTree.parse(results_path)
    marked = 0
    for case in tree.getroot().iter("testcase"):
        name = f"{case.get('classname')}.{case.get('name')}"
        found = errors.get(name, [])
        if found and case.find("failure") is None:
            failure = ElementTree.SubElement(case, "failure")
            failure.set("message", f"{len(found)} simulator errors, first: {found[0]}")
            marked += 1
    # Errors outside any test fail the first test, so they are never lost
    if None in errors:
        first = next(tree.getroot().iter("testcase"), None)
        if first is not None and first.find("failure") is None:
            failure = ElementTree.SubElement(first, "failure")
            failure.set("message", f"simulator error outside a test: {errors[None][0]}")
            marked += 1
    tree.write(results_path)
    for name, lines in errors.items():
        print(f"{name}: {len(lines)} simulator errors, first: {lines[0]}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
