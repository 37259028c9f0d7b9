"""Write pass or fail for a cocotb results file: pass needs at least one test and no failure."""
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path


def main():
    results, status = Path(sys.argv[1]), Path(sys.argv[2])
    passed = False
    if results.exists():
        try:
            cases = list(ElementTree.parse(results).getroot().iter("testcase"))
        except ElementTree.ParseError:
            cases = []
        passed = bool(cases) and all(case.find("failure") is None and case.find("error") is None
                                     for case in cases)
        for case in cases:
            bad = case.find("failure") is not None or case.find("error") is not None
            print(f"{'FAIL' if bad else 'PASS'} {case.get('name')} {float(case.get('time', 0)):.1f} s")
    status.write_text("pass\n" if passed else "fail\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
