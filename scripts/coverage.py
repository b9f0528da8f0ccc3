#!/usr/bin/env python3
# ============================================================================
# coverage.py : per-file RTL coverage report and limits
# ============================================================================
"""The lcov file comes from verilator_coverage --write-info on the line and
branch points alone, the data file from verilator_coverage --write."""
import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

LINE_LIMIT = 90.0
BRANCH_LIMIT = 90.0

RTL_FILE = re.compile(r"(?:^|/)rtl/(\w+\.svh?)$")
COVER = re.compile(r"`AMB_COVER\(\s*(\w+)\s*,")
PORT = re.compile(r"^\s*(?:input|output)\s+.*?(\w+_[io])\s*,?\s*$")

problems = []


def problem(text):
    problems.append(text)
    print(f"FAIL coverage ({text})")


def stop(text):
    print(f"FAIL coverage ({text})")
    sys.exit(1)


def rtl_name(path):
    match = RTL_FILE.search(path)
    return match[1] if match else None


# ============================================================================
# Inputs
# ============================================================================


def read_info(path):
    """Line and branch counts per RTL file from an lcov file."""
    lines = defaultdict(lambda: defaultdict(int))
    branches = defaultdict(lambda: defaultdict(int))
    name = None
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        tag, _, value = text.partition(":")
        if tag == "SF":
            name = rtl_name(value)
        elif tag == "DA":
            fields = value.split(",")
            if len(fields) < 2 or not fields[0].isdigit() or not fields[1].isdigit():
                stop(f"{path}:{number}: unparsed line: {text}")
            if name:
                lines[name][int(fields[0])] += int(fields[1])
        elif tag == "BRDA":
            fields = value.split(",")
            if len(fields) != 4 or not fields[0].isdigit():
                stop(f"{path}:{number}: unparsed line: {text}")
            count = 0 if fields[3] == "-" else int(fields[3])
            if name:
                branches[name][(int(fields[0]), fields[1], fields[2])] += count
        elif tag in ("TN", "LF", "LH", "BRF", "BRH", "FN", "FNDA", "FNF", "FNH") or \
                text == "end_of_record":
            continue
        else:
            stop(f"{path}:{number}: unparsed line: {text}")
    return lines, branches


def read_dat(path):
    """Points of a coverage data file as dictionaries of their fields."""
    points = []
    for number, text in enumerate(Path(path).read_text(errors="replace").splitlines(), 1):
        if text.startswith("#") or not text.strip():
            continue
        match = re.match(r"^C '(.*)' (\d+)$", text)
        if not match:
            stop(f"{path}:{number}: unparsed line: {text[:80]}")
        fields = {}
        for item in match[1].split("\x01"):
            if item:
                key, _, value = item.partition("\x02")
                fields[key] = value
        if "f" not in fields or "t" not in fields:
            stop(f"{path}:{number}: point without file or type")
        fields["count"] = int(match[2])
        points.append(fields)
    return points


def read_rules(path, sources):
    """Exclusion rules: file or *, pattern or START..END, reason."""
    rules = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = text.split(None, 2)
        if len(fields) < 3:
            stop(f"{path}:{number}: a rule needs a file, a pattern and a reason")
        if fields[0] != "*" and fields[0] not in sources:
            stop(f"{path}:{number}: {fields[0]} is not an RTL file")
        start, _, end = fields[1].partition("..")
        rules.append((fields[0], re.compile(start), re.compile(end) if end else None, number))
    return rules


def rule_lines(text, start, end):
    """Line numbers that a rule covers in one source file."""
    matched = set()
    inside = False
    for index, line in enumerate(text, 1):
        if end is None:
            if start.search(line):
                matched.add(index)
        elif inside or start.search(line):
            matched.add(index)
            inside = not (inside and end.search(line))
    return matched


def read_unreached(path):
    listed = {}
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        if not text.strip() or text.lstrip().startswith("#"):
            continue
        fields = text.split(None, 1)
        if len(fields) < 2:
            stop(f"{path}:{number}: a cover point needs a reason")
        listed[fields[0]] = fields[1]
    return listed


# ============================================================================
# Report
# ============================================================================


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--info", required=True)
    parser.add_argument("--dat", required=True)
    parser.add_argument("--filelist", required=True, action="append",
                        help="file list, once per block; files in several lists count once")
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--covers", required=True)
    parser.add_argument("--top", default="amb_top.sv")
    args = parser.parse_args()

    files = []
    sources = {}
    for filelist in args.filelist:
        rtl_dir = Path(filelist).parent
        for line in Path(filelist).read_text().splitlines():
            name = line.strip()
            if name.endswith(".sv") and name not in sources:
                files.append(name)
                sources[name] = (rtl_dir / name).read_text().splitlines()
    units = [name for name in files if any(re.match(r"\s*module\s", line) for line in sources[name])]

    lines, branches = read_info(args.info)
    points = read_dat(args.dat)
    rules = read_rules(args.exclude, sources)
    listed = read_unreached(args.covers)

    # Exclusions by source text
    excluded = defaultdict(set)
    for target, start, end, number in rules:
        dropped = 0
        for name in (sources if target == "*" else [target]):
            matched = rule_lines(sources[name], start, end)
            dropped += sum(1 for line in lines[name] if line in matched)
            dropped += sum(1 for key in branches[name] if key[0] in matched)
            excluded[name] |= matched
        if not dropped:
            problem(f"exclusion rule on line {number} matches no point in {target}")

    # Lines and branches per file
    print(f"{'file':<20} {'lines':>11} {'%':>6} {'branches':>11} {'%':>6} {'excluded':>9}")
    total = [0, 0, 0, 0]
    present = defaultdict(int)
    for point in points:
        present[rtl_name(point["f"])] += 1
    for name in units:
        if not present[name]:
            problem(f"no data for {name}")
            continue
        # Continuous assignments and instances alone carry toggle points only
        if not lines[name] and not branches[name]:
            print(f"{name:<20} {'-':>11} {'':>6} {'-':>11} {'':>6} {'':>9}  "
                  f"{present[name]} toggle points, no statements")
            continue
        kept_lines = {line: count for line, count in lines[name].items() if line not in excluded[name]}
        kept_branches = {key: count for key, count in branches[name].items()
                         if key[0] not in excluded[name]}
        dropped = len(lines[name]) - len(kept_lines) + len(branches[name]) - len(kept_branches)
        line_hit = sum(1 for count in kept_lines.values() if count)
        branch_hit = sum(1 for count in kept_branches.values() if count)
        line_pct = percent(line_hit, len(kept_lines))
        branch_pct = percent(branch_hit, len(kept_branches))
        print(f"{name:<20} {line_hit:>5}/{len(kept_lines):<5} {line_pct:6.1f} "
              f"{branch_hit:>5}/{len(kept_branches):<5} {branch_pct:6.1f} {dropped:>9}")
        total = [total[0] + line_hit, total[1] + len(kept_lines),
                 total[2] + branch_hit, total[3] + len(kept_branches)]
        missed = sorted({line for line, count in kept_lines.items() if not count} |
                        {key[0] for key, count in kept_branches.items() if not count})
        if line_pct < LINE_LIMIT or branch_pct < BRANCH_LIMIT:
            problem(f"{name} at {line_pct:.1f}% of lines and {branch_pct:.1f}% of branches, "
                    f"limits {LINE_LIMIT:.0f}% and {BRANCH_LIMIT:.0f}%, missed lines "
                    f"{' '.join(map(str, missed[:40]))}")
        elif missed:
            print(f"INFO coverage {name} missed lines {' '.join(map(str, missed[:40]))}")
    print(f"{'all units':<20} {total[0]:>5}/{total[1]:<5} {percent(total[0], total[1]):6.1f} "
          f"{total[2]:>5}/{total[3]:<5} {percent(total[2], total[3]):6.1f}")

    # Cover points of the RTL, summed over instances
    expected = {}
    for name in files:
        for index, text in enumerate(sources[name], 1):
            for match in COVER.finditer(text):
                expected[f"{name}:{match[1]}"] = index
    hits = defaultdict(int)
    for point in points:
        name = rtl_name(point["f"])
        if point["t"] == "user" and name:
            hits[f"{name}:{point.get('o', '')}"] += point["count"]
    for key in listed:
        if key not in expected:
            problem(f"listed cover point {key} is not in the RTL")
    unhit = 0
    for key in sorted(expected):
        if hits[key]:
            if key in listed:
                problem(f"cover point {key} is listed as unreachable but was hit {hits[key]} times")
        elif key in listed:
            print(f"INFO cover {key} not hit, listed: {listed[key]}")
        else:
            unhit += 1
            problem(f"cover point {key} (line {expected[key]}) not hit")
    reached = sum(1 for key in expected if hits[key])
    print(f"INFO cover points: {len(expected)} in the RTL, {reached} hit, "
          f"{sum(1 for key in expected if key in listed and not hits[key])} listed as unreachable, "
          f"{unhit} missed")
    if not expected:
        problem("no AMB_COVER points found in the RTL")

    # Toggle of the top-level ports, reported only
    ports = {match[1] for line in sources[args.top] for match in [PORT.match(line)] if match}
    toggles = defaultdict(int)
    for point in points:
        if point["t"] == "toggle" and rtl_name(point["f"]) == args.top:
            signal = re.sub(r"[\[:].*$", "", point.get("o", ""))
            # The benches name the block's instance dut, inside a wrapper or not
            if signal in ports and point.get("h", "").rsplit(".", 1)[-1] == "dut":
                toggles[point["o"]] += point["count"]
    if not toggles:
        problem(f"no toggle data for the ports of {args.top}")
    else:
        quiet = sorted(name for name, count in toggles.items() if not count)
        print(f"INFO toggle of {args.top} ports: {len(toggles) - len(quiet)} of {len(toggles)} "
              f"transitions seen ({percent(len(toggles) - len(quiet), len(toggles)):.1f}%)")
        for name in quiet[:20]:
            print(f"INFO toggle not seen: {name}")

    if problems:
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
