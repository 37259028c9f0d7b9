#!/usr/bin/env python3
"""Draw one-line RTL faults with shuf and append them to the mutant table."""
import argparse
import csv
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
TABLE = Path(__file__).with_name("mutants.tsv")
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]

# Units with their RTL files
UNITS = {
    "cell_pool": ["rtl/ltm_cell_pool.sv", "rtl/ltm_free_list.sv", "rtl/ltm_release_count.sv"],
    "queue_link": ["rtl/ltm_queue_link.sv", "rtl/ltm_cell_link.sv"],
    "port_calendar": ["rtl/ltm_port_calendar.sv"],
    "scheduler": ["rtl/ltm_scheduler.sv", "rtl/ltm_sched_dwrr.sv", "rtl/ltm_sched_guar.sv", "rtl/ltm_sched_shaper.sv"],
    "pfc_gen": ["rtl/ltm_pfc_gen.sv"],
    "csr": ["rtl/ltm_csr.sv", "rtl/ltm_csr_events.sv", "rtl/ltm_csr_setting.sv", "rtl/ltm_csr_adm_set.sv",
            "rtl/ltm_csr_sched_set.sv", "rtl/ltm_csr_counters.sv", "rtl/ltm_csr_wd_set.sv"],
    "mc_replicator": ["rtl/ltm_mc_replicator.sv"],
    "watchdog": ["rtl/ltm_watchdog.sv"],
    "dequeue": ["rtl/ltm_dequeue.sv", "rtl/ltm_port_walker.sv", "rtl/ltm_maint_walker.sv"],
    "aging": ["rtl/ltm_aging.sv"],
    "sched_guar": ["rtl/ltm_sched_guar.sv"],
    "sched_shaper": ["rtl/ltm_sched_shaper.sv"],
    "admission": ["rtl/ltm_admission.sv", "rtl/ltm_adm_parse.sv", "rtl/ltm_adm_check.sv",
                  "rtl/ltm_adm_mcast_check.sv", "rtl/ltm_adm_counters.sv", "rtl/ltm_adm_decide.sv",
                  "rtl/ltm_adm_ids.sv"],
}

# Draws restricted to the two-lane work (--since) also take the pair stage of admission and the top
SINCE_UNITS = dict(UNITS, admission=UNITS["admission"] + ["rtl/ltm_adm_pair.sv"], top=["rtl/ltm_top.sv"])

# Test a drawn row names until it is set by hand: a unit testbench, or top.MODULE[.CASE]
DEFAULT_TEST = {"sched_guar": "scheduler", "sched_shaper": "scheduler", "dequeue": "top.test_flush",
                "aging": "top.test_aging"}

# Statement shapes: the text an operator may touch and the name it drives
CONDITION = re.compile(r"^(?:end\s+else\s+|else\s+)?if\s*\((?P<expr>.*)\)\s*begin$")
CONTINUOUS = re.compile(r"^assign\s+(?P<lhs>\S.*?)\s*=\s(?P<expr>.*);$")
PROCEDURAL = re.compile(r"^(?P<lhs>[\w.]+(?:\[[^\]]*\])*)\s*(?:<=|=)\s(?P<expr>.*);$")
RETURN = re.compile(r"^(?:\w+:\s*)?(?P<lhs>return)\s+(?P<expr>.*);$")
CONNECTION = re.compile(r"^\.(?P<lhs>\w+)\s*\((?P<expr>.*)\),?$")

# A continuous assignment of a constant is a tie-off, not logic
CONSTANT = re.compile(r"^(?:'[01]|\d*'[bdh]\w+|'\{default: '[01]\})$")

# Faults on these driven names change values moved or computed, all others change control
DATAPATH = re.compile(
    r"cell|entry|tag|data|packet|node|desc|addr|limit|queue|refill_word|spill_word|"
    r"free_count|stat_q_packets|next_count|old_count|write_count|last_count|_next$|^head$|^second$|^tail$"
)

# Value names of the units drawn second: counters, levels, lengths, indices, data and settings moved.
# The first draw keeps its own list, so a re-draw of it gives the same rows.
VALUES = re.compile(
    r"queue|_port$|^port$|_len$|len_max|level|value|cost|gain|sum|room|_cap$|deficit|remaining|bucket|"
    r"^count$|total|delta|timer|elapsed|quanta|data|desc|node|index|weight|bytes|pkts|^drop_|"
    r"^(?:enter|leave)_limit$|^packets$|since_maint|subround|_commit$|in_flight|field_min|^kept$|base$|"
    r"open_next|^tc$|hyst|^offset$|^result$|held_high|_pool$|^timeout$|^restore$|^age_tick$|"
    r"^word$|^entry$|^shaper$|port_shaper|class_of|^waits|^arrival$|^scan$|scan_group$|stat_group_q$"
)
FIRST = ("cell_pool", "queue_link", "port_calendar")
DATAPATH_OF = {unit: DATAPATH if unit in FIRST else VALUES for unit in UNITS}
SINCE_DATAPATH = dict(DATAPATH_OF, top=VALUES)
SINCE_TEST = {"admission": "unit-tl.admission", "cell_pool": "unit-tl.cell_pool", "queue_link": "unit-tl.queue_link",
              "csr": "unit-tl.csr", "top": "top-tl.test_tl_random"}

SWAP = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">", "&&": "||", "||": "&&"}


def swap_arms(expr):
    """Swap the two arms of the first ?: whose arms hold no other ?:."""
    start = expr.find(" ? ")
    if start < 0:
        return None
    depth = 0
    middle = None
    for index in range(start + 3, len(expr)):
        char = expr[index]
        depth += {"(": 1, ")": -1, "{": 1, "}": -1}.get(char, 0)
        if middle is None and depth == 0 and expr.startswith(" : ", index):
            middle = index
        elif middle is not None and (depth < 0 or (depth == 0 and char == ",")):
            break
    else:
        index = len(expr)
    if middle is None or depth > 0:
        return None
    first, second = expr[start + 3:middle], expr[middle + 3:index]
    if "?" in first + second:
        return None
    return expr[:start + 3] + second + " : " + first + expr[index:]


def off_by_one(match):
    value = int(match.group("value"))
    return match.group("prefix") + str(value - 1 if value else 1)


# Fixed list of operators, in the order they are tried on a drawn line
OPERATORS = [
    ("reset_invert", "value", None),
    ("eq_ne", "logic", re.compile(r"==|!=")),
    ("lt_le", "logic", re.compile(r"(?<![<=>!-])(<=|<|>=|>)(?![<>=])")),
    ("and_or", "logic", re.compile(r"&&|\|\|")),
    ("drop_not", "logic", re.compile(r"!(?!=)")),
    ("plus_minus", "value", re.compile(r" [+-] ")),
    ("zeros_ones", "value", re.compile(r"(?<![\w'])'[01]\b")),
    ("bit_flip", "value", re.compile(r"\b1'b[01]\b")),
    ("const_off", "value", re.compile(r"(?P<prefix>(?<![\w'.])|'d)(?P<value>\d+)(?![\w'.])")),
    ("swap_arms", "value", None),
]

REPLACE = {
    "plus_minus": lambda m: " - " if "+" in m.group(0) else " + ",
    "zeros_ones": lambda m: "'1" if m.group(0) == "'0" else "'0",
    "bit_flip": lambda m: "1'b1" if m.group(0) == "1'b0" else "1'b0",
    "const_off": off_by_one,
}


def statement(text):
    """(lhs, expr, is_condition) of a one-line statement, or None."""
    for pattern in (CONDITION, CONTINUOUS, RETURN, CONNECTION, PROCEDURAL):
        match = pattern.match(text)
        if match:
            lhs = match.groupdict().get("lhs", "")
            return lhs, match.span("expr"), pattern is CONDITION
    return None


def source(name, revision):
    """A file of the RTL at a commit, so that a draw can be repeated."""
    return subprocess.run(["git", "show", f"{revision}:{name}"], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout


def faults(name, revision, datapath=DATAPATH):
    """Every line of a file with the faults the operator list makes of it."""
    lines = source(name, revision).splitlines()
    reset_indent = None
    for number, line in enumerate(lines, 1):
        code = line.split("//")[0].rstrip()
        text = code.strip()
        indent = len(code) - len(code.lstrip())
        if reset_indent is not None and text and indent <= reset_indent:
            reset_indent = None
        if re.match(r"^(?:end\s+else\s+)?if\s*\(!rst_n\)", text):
            reset_indent = indent
            continue
        parsed = statement(text)
        if not parsed:
            continue
        lhs, (begin, end), is_condition = parsed
        if text.startswith("assign") and CONSTANT.match(text[begin:end]):
            continue
        begin, end = begin + indent, end + indent
        expr = code[begin:end]
        name = re.sub(r"\[.*?\]", "", lhs).split(".")[-1]
        found = []
        for operator, family, pattern in OPERATORS:
            if operator == "reset_invert":
                if reset_indent is None or expr not in ("1'b0", "1'b1", "'0", "'1"):
                    continue
                new_expr = {"1'b0": "1'b1", "1'b1": "1'b0", "'0": "'1", "'1": "'0"}[expr]
            elif operator == "swap_arms":
                new_expr = swap_arms(expr)
                if new_expr is None:
                    continue
            else:
                match = pattern.search(expr)
                if not match:
                    continue
                if operator in ("eq_ne", "lt_le", "and_or"):
                    new_text = SWAP[match.group(0)]
                elif operator == "drop_not":
                    new_text = ""
                else:
                    new_text = REPLACE[operator](match)
                new_expr = expr[:match.start()] + new_text + expr[match.end():]
            control = family == "logic" or is_condition or not datapath.search(name)
            new = line[:begin] + new_expr + line[end:]
            found.append((operator, "control" if control else "datapath", new))
        if found:
            yield number, line, found


LANES_IF = re.compile(r"^if\s*\(LANES\s*(?P<op>>|==)\s*1\)\s*begin\b")


def two_lane_lines(name, revision, since):
    """Numbers of the lines of a file that the two-lane work wrote or that only the two-lane build
    uses: lines that git blame puts after commit since, and every line of a LANES > 1 generate
    branch (the if of LANES > 1 or the else of LANES == 1), less the lines of the one-lane
    branches (the if of LANES == 1 or the else of LANES > 1), which the two-lane build does
    not use."""
    blame = subprocess.run(["git", "blame", "-s", "-l", f"{since}..{revision}", "--", name], cwd=ROOT,
                           capture_output=True, text=True, check=True).stdout.splitlines()
    wanted = {number for number, line in enumerate(blame, 1) if not line.startswith("^")}

    # Branches open as (depth, lanes) entries and close at the end that returns to their depth
    depth, branches, one_only = 0, [], set()
    for number, line in enumerate(source(name, revision).splitlines(), 1):
        text = line.split("//")[0].strip()
        inside = any(lanes == "two" for _, lanes in branches)
        match = LANES_IF.match(text)
        if match:
            branches.append((depth, "two" if match.group("op") == ">" else "one"))
        for word in re.finditer(r"\b(begin|end)\b", text):
            depth += 1 if word.group(1) == "begin" else -1
            if word.group(1) == "end" and branches and depth == branches[-1][0]:
                _, lanes = branches.pop()
                if re.match(r"\s*else\s+begin\b", text[word.end():]):
                    branches.append((depth, "two" if lanes == "one" else "one"))
        if inside or any(lanes == "two" for _, lanes in branches):
            wanted.add(number)
        elif any(lanes == "one" for _, lanes in branches) and not match:
            one_only.add(number)
    return wanted - one_only


def logic_lines(files, revision):
    count = 0
    for name in files:
        for line in source(name, revision).splitlines():
            if line.strip() and not line.strip().startswith("//"):
                count += 1
    return count


def own_files(unit):
    """A unit's files less those that a unit later in the list split off from it."""
    later = list(UNITS)[list(UNITS).index(unit) + 1:]
    return [name for name in UNITS[unit] if not any(name in UNITS[other] for other in later)]


def largest_remainder(total, weights):
    exact = {key: total * weight / sum(weights.values()) for key, weight in weights.items()}
    shares = {key: int(value) for key, value in exact.items()}
    order = sorted(exact, key=lambda key: exact[key] - shares[key], reverse=True)
    for key in order[: total - sum(shares.values())]:
        shares[key] += 1
    return shares


def random_source(seed, unit, kind, folder):
    """A fixed byte stream for shuf: SHA-256 of seed, unit, kind and a block number."""
    path = Path(folder) / f"{unit}.{kind}.bin"
    blocks = (hashlib.sha256(f"{seed}/{unit}/{kind}/{block}".encode()).digest() for block in range(4096))
    path.write_bytes(b"".join(blocks))
    return path


def read_table(path):
    header, rows = [], []
    if path.exists():
        lines = path.read_text().splitlines()
        header = [line for line in lines if line.startswith("#")]
        body = [line for line in lines if not line.startswith("#")]
        rows = list(csv.DictReader(body, delimiter="\t"))
    return header, rows


def write_rows(stream, header, rows):
    stream.writelines(line + "\n" for line in header)
    writer = csv.DictWriter(stream, COLUMNS, delimiter="\t", lineterminator="\n")
    writer.writeheader()
    writer.writerows(rows)


def write_table(path, header, rows):
    with path.open("w", newline="") as stream:
        write_rows(stream, header, rows)


def next_number(header, rows):
    used = [int(row["id"][1:]) for row in rows]
    used += [int(n) for line in header for n in re.findall(r"^# removed: M(\d+)", line)]
    return max(used, default=0) + 1


def since_logic_lines(files, revision, since):
    """Lines of logic of the files that the --since rule takes."""
    count = 0
    for name in files:
        wanted = two_lane_lines(name, revision, since)
        for number, line in enumerate(source(name, revision).splitlines(), 1):
            if number in wanted and line.strip() and not line.strip().startswith("//"):
                count += 1
    return count


def has_datapath(files, args, datapath):
    for name in files:
        allowed = two_lane_lines(name, args.rev, args.since)
        for number, _, found in faults(name, args.rev, datapath):
            if number in allowed and any(kind == "datapath" for _, kind, _ in found):
                return True
    return False


def draw(args, header, rows):
    units, datapath_of, tests = UNITS, DATAPATH_OF, DEFAULT_TEST
    if args.since:
        units, datapath_of, tests = SINCE_UNITS, SINCE_DATAPATH, SINCE_TEST
    if args.design:
        weights = {unit: logic_lines(own_files(unit), args.rev) for unit in UNITS}
        shares = largest_remainder(args.design, weights)
        args.count = sum(shares[unit] for unit in args.units)
        args.weights = weights
    elif args.since:
        weights = {unit: since_logic_lines(units[unit], args.rev, args.since) for unit in args.units}
        shares = largest_remainder(args.count, weights)
        args.weights = weights
    else:
        weights = {unit: logic_lines(UNITS[unit], args.rev) for unit in args.units}
        shares = largest_remainder(args.count, weights)
    control = {unit: shares[unit] // 2 for unit in args.units}
    odd = sorted((unit for unit in args.units if shares[unit] % 2), key=lambda unit: -shares[unit])
    if args.since:
        # A unit with no datapath candidate takes its odd row in control logic first
        odd.sort(key=lambda unit: has_datapath(units[unit], args, datapath_of[unit]))
    for unit in odd[: args.control - sum(control.values())]:
        control[unit] += 1
    if sum(control.values()) != args.control:
        sys.exit(f"draw.py: cannot place {args.control} control rows in shares {shares}")

    taken = {(row["file"], row["old"]) for row in rows}
    number = next_number(header, rows)
    added = []
    with tempfile.TemporaryDirectory() as folder:
        for unit in args.units:
            for kind, wanted in (("control", control[unit]), ("datapath", shares[unit] - control[unit])):
                candidates = {}
                for name in units[unit]:
                    allowed = two_lane_lines(name, args.rev, args.since) if args.since else None
                    for line_number, line, found in faults(name, args.rev, datapath_of[unit]):
                        picks = [fault for fault in found if fault[1] == kind]
                        if allowed is not None and line_number not in allowed:
                            continue
                        if picks and (name, line) not in taken:
                            candidates[f"{name}:{line_number}"] = (name, line_number, line, picks[0])
                if len(candidates) < wanted:
                    sys.exit(f"draw.py: {unit} has {len(candidates)} {kind} lines, {wanted} wanted")
                source = random_source(args.seed, unit, kind, folder)
                drawn = subprocess.run(
                    ["shuf", "-n", str(wanted), f"--random-source={source}"],
                    input="\n".join(candidates) + "\n", capture_output=True, text=True, check=True,
                ).stdout.split()
                for key in drawn:
                    name, line_number, line, (operator, _, new) = candidates[key]
                    added.append({
                        "id": f"M{number:02d}", "unit": unit, "file": name, "line": line_number,
                        "kind": kind, "operator": operator, "old": line, "new": new,
                        "test": tests.get(unit, unit),
                    })
                    taken.add((name, line))
                    number += 1
    return shares, control, added


def commit(revision):
    return subprocess.run(["git", "rev-parse", "--short", revision], cwd=ROOT, capture_output=True,
                          text=True, check=True).stdout.strip()


def remove(args, header, rows):
    """Take out a row whose mutant does not build or whose line is gone, as run.py found it."""
    outcome_file = Path(args.results or ROOT / "build" / "mutants" / "results") / f"mutant.{args.remove}.outcome"
    outcome = outcome_file.read_text().strip() if outcome_file.exists() else ""
    if not outcome.startswith(("does not build", "line gone")):
        sys.exit(f"draw.py: {args.remove} stays, its outcome is '{outcome or 'missing'}'")
    rows = [row for row in rows if row["id"] != args.remove]
    header.append(f"# removed: {args.remove}, {outcome.splitlines()[0]}")
    return header, rows


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("units", nargs="*", help=f"units to draw from: {', '.join(UNITS)}")
    parser.add_argument("--seed", help="seed of this draw, a new one for every draw")
    parser.add_argument("--count", type=int, help="rows to add")
    parser.add_argument("--design", type=int, help="rows of the whole design, each named unit taking its "
                        "share by the lines of logic of every unit, instead of --count")
    parser.add_argument("--control", type=int, help="how many of them in control logic")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--rev", default="HEAD", help="commit whose RTL is drawn from")
    parser.add_argument("--dry-run", action="store_true", help="print the rows, leave the table")
    parser.add_argument("--remove", help="id of a row that does not build or whose line is gone")
    parser.add_argument("--results", help="results folder of run.py, for --remove")
    parser.add_argument("--candidates", action="store_true", help="list every candidate fault")
    parser.add_argument("--since", help="draw only from lines that git blame puts after this commit "
                        "and lines of LANES > 1 generate branches, less the one-lane branches, in the "
                        "units of SINCE_UNITS")
    args = parser.parse_args()
    known = SINCE_UNITS if args.since else UNITS
    unknown = [unit for unit in args.units if unit not in known]
    if unknown:
        parser.error(f"unknown units {unknown}, known are {list(known)}")
    if args.since and args.design:
        parser.error("--since takes --count, not --design")

    if args.candidates:
        for unit in args.units or known:
            for name in known[unit]:
                allowed = two_lane_lines(name, args.rev, args.since) if args.since else None
                datapath = (SINCE_DATAPATH if args.since else DATAPATH_OF)[unit]
                for number, line, found in faults(name, args.rev, datapath):
                    if allowed is not None and number not in allowed:
                        continue
                    for operator, kind, new in found:
                        print(f"{name}:{number}\t{kind}\t{operator}\t{line.strip()}\t->\t{new.strip()}")
        return 0

    header, rows = read_table(args.table)
    if not header:
        header = [
            "# Mutant table, generated by dv/mutants/draw.py. Rows are only added by later draws,",
            "# and a row leaves only when its mutant does not build or its line is gone (draw.py --remove).",
            "# Each draw runs, per unit and kind, shuf -n N --random-source=S over the candidate lines",
            "# (file:line, in file order), where S is the SHA-256 of seed/unit/kind/block for blocks 0 to 4095.",
            "# A draw splits its rows over the units by their lines of logic, half of them in control logic.",
            "# A drawn line takes the first operator of the script's fixed list that gives a fault of its kind.",
        ]
    if args.remove:
        header, rows = remove(args, header, rows)
        write_table(args.table, header, rows)
        return 0

    if not (args.units and args.seed and (args.count is None) != (args.design is None)
            and args.control is not None):
        parser.error("a draw needs units, --seed, --count or --design, and --control")
    if any(line.startswith("# draw") and f"--seed {args.seed} " in line for line in header):
        sys.exit(f"draw.py: seed {args.seed} was drawn already, pick a new one")

    shares, control, added = draw(args, header, rows)
    size = f"--design {args.design}" if args.design else f"--count {args.count}"
    since = f" --since {commit(args.since)}" if args.since else ""
    command = (f"python3 dv/mutants/draw.py --seed {args.seed} {size} "
               f"--control {args.control} --rev {commit(args.rev)}{since} {' '.join(args.units)}")
    split = ", ".join(f"{unit} {control[unit]}+{shares[unit] - control[unit]}" for unit in args.units)
    note = [f"# draw {added[0]['id']}-{added[-1]['id']}: {command}",
            f"#   control+datapath rows per unit: {split}"]
    if args.since:
        total = sum(args.weights.values())
        exact = ", ".join(f"{unit} {lines} ({args.count * lines / total:.3f})"
                          for unit, lines in args.weights.items())
        note += [f"#   candidate lines of logic per unit (share of {args.count}): {exact}; all {total}"]
    if args.design:
        total = sum(args.weights.values())
        exact = ", ".join(f"{unit} {lines} ({args.design * lines / total:.3f})"
                          for unit, lines in args.weights.items())
        note += [f"#   lines of logic per unit (share of {args.design}): {exact}; all units {total}",
                 f"#   rows by largest remainder: {', '.join(f'{u} {shares[u]}' for u in UNITS)}"]
    if args.dry_run:
        write_rows(sys.stdout, note, added)
        return 0
    write_table(args.table, header + note, rows + added)
    print(f"draw.py: {len(added)} rows added to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
