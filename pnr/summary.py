#!/usr/bin/env python3
"""Figures of a finished layout from the flow's reports and logs, and the pass criteria."""
import re
import sys
from pathlib import Path

SLOW, FAST = "WC", "BC"
# Slack figures of each corner, every one of them gated
SLACKS = [(check, figure) for check in ("setup", "hold") for figure in ("wns", "tns")]
# Stages of the flow, by the first digit of their logs
STAGES = {"2": "floorplan", "3": "place", "4": "cts", "5": "route", "6": "finish"}
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\.")


class ReportError(Exception):
    pass


def read_corners(path):
    if not path.exists():
        raise ReportError(f"{path} is missing")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split()
        try:
            if len(words) == 2:
                figures[words[0]] = float(words[1])
            elif len(words) == 3:
                figures[(words[0], words[1])] = float(words[2])
            else:
                raise ValueError
        except ValueError:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'") from None
    needed = ["cells", "macros", "area_um2", "unrouted_nets"]
    needed += [(f"{check}_{figure}_ps", corner) for check, figure in SLACKS for corner in (SLOW, FAST)]
    for key in needed:
        if key not in figures:
            raise ReportError(f"{path} has no line for {key if isinstance(key, str) else ' '.join(key)}")
    return figures


def count_violations(path):
    # Every violation of the router's report begins with its type
    if not path.exists():
        raise ReportError(f"{path} is missing")
    count = 0
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line and not line[0].isspace():
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    return count


def stage_times(log_dir):
    times = {}
    for log in sorted(log_dir.glob("[2-6]_*.log")):
        seconds = None
        for line in log.read_text(errors="replace").splitlines():
            match = ELAPSED.match(line)
            if match:
                hours, minutes, rest = match.groups()
                seconds = int(hours or 0) * 3600 + int(minutes) * 60 + float(rest)
            elif line.startswith("Elapsed time:"):
                raise ReportError(f"{log}: cannot parse '{line}'")
        if seconds is None:
            raise ReportError(f"{log} has no elapsed time")
        stage = STAGES[log.name[0]]
        times[stage] = times.get(stage, 0.0) + seconds
    for stage in STAGES.values():
        if stage not in times:
            raise ReportError(f"no log of the {stage} stage in {log_dir}")
    return times


def main():
    if len(sys.argv) != 3:
        print("usage: summary.py REPORTS_DIR LOG_DIR", file=sys.stderr)
        return 2
    reports, logs = Path(sys.argv[1]), Path(sys.argv[2])
    try:
        figures = read_corners(reports / "6_corners.rpt")
        violations = count_violations(reports / "5_route_drc.rpt")
        times = stage_times(logs)
    except ReportError as error:
        print(f"pnr: {error}")
        return 1

    print(f"pnr: {int(figures['cells'])} cells ({int(figures['macros'])} macros), "
          f"area {figures['area_um2']:.0f} um2")
    for corner in (SLOW, FAST):
        print(f"pnr: {corner}: " + ", ".join(f"{check} WNS {figures[(check + '_wns_ps', corner)]:.1f} ps, "
                                             f"TNS {figures[(check + '_tns_ps', corner)]:.1f} ps"
                                             for check in ("setup", "hold")))
    print(f"pnr: {int(figures['unrouted_nets'])} unrouted nets, {violations} router DRC violations")
    print("pnr: minutes per stage: " + ", ".join(f"{stage} {seconds / 60:.1f}"
                                                 for stage, seconds in times.items()))

    failures = []
    if figures["unrouted_nets"]:
        failures.append("unrouted nets")
    if violations:
        failures.append("router DRC violations")
    for corner in (SLOW, FAST):
        for check, figure in SLACKS:
            if figures[(f"{check}_{figure}_ps", corner)] < 0:
                failures.append(f"negative {check} {figure.upper()} at {corner}")
    if failures:
        print("pnr: failed: " + ", ".join(failures))
        return 1
    print("pnr: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
