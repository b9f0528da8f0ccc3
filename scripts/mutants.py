#!/usr/bin/env python3
# ============================================================================
# mutants.py : draws and runs one-line RTL mutants
# ============================================================================
"""One-line RTL faults, applied to a copy of rtl/ and run against a test.

draw   adds rows to dv/mutants/mutants.tsv until every file of rtl/ holds its
       share of DRAWN_TOTAL in proportion to its size, at least three. Lines
       are drawn with shuf and each line's operator is drawn with shuf among
       the operators of the fixed list that apply to it. Existing rows are
       never redrawn.
       With --since REV only the lines that git diff marks as added since REV
       are drawn, until every changed file holds its share of SINCE_TOTAL in
       proportion to its changed candidate lines, at least SINCE_MINIMUM.
       --files NAME,... draws over these files of rtl/ only, --without
       REV,... leaves out the lines that git blame gives to these commits,
       and --tests SET gives the rows the tests of SET in TEST_SETS, so that
       two features landed in the same range are drawn apart.
run    applies each row to a copy of the tree in $BUILD_DIR/mutants/<id> and
       runs the row's test there. A killed mutant prints PASS, a survivor
       FAIL, a waived survivor KNOWN. A row proved equivalent re-runs its
       proof when that takes seconds (PASS when it closes) and prints KNOWN
       otherwise. A row that does not build, whose line is gone, whose test
       times out or whose top-level tests were all stopped without a verdict
       prints FAIL, because no test killed it. Each line ends with the
       row's wall-clock and CPU seconds.
       With --sample it runs a fixed sample of the table: every third row in
       table order, the first, fourth, seventh and so on. CI runs the sample
       and make mutants every row.
prove  runs the miter proofs named in the waiver column, or one row against
       a given miter script.
drop   moves rows that do not build to dv/mutants/dropped.tsv, whose lines
       are never drawn again.
"""
import csv
import os
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = Path(os.environ.get("BUILD_DIR") or ROOT / "build") / "mutants"
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
DROPPED = ROOT / "dv" / "mutants" / "dropped.tsv"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test", "waiver"]
HEADER = ("# Deliberate test bugs: one-line RTL faults that scripts/mutants.py applies "
          "to a copy of rtl/, never to the product\n")

# Wall-clock backstop of one row. Reaching it is a failure, never a kill. The
# top-level tests stop at their own CPU limits, and their wall-clock backstop
# is four times the largest of them (900 s), so this one lies above it. A row
# at low priority beside the CI test step can take many times its CPU time: a
# unit row of about 80 s once took more than 420 s.
ROW_SECONDS = int(os.environ.get("MUTANT_ROW_SECONDS") or 4000)
PROOF_SECONDS = 1800

# Rows of the CI sample, every SAMPLE_STEP-th row from the first
SAMPLE_STEP = 3

# Proofs that close within seconds, re-run with every mutant run. The others
# take minutes and are run by make mutants-proofs.
CI_PROOFS = {"dv/mutants/miter_prpg.sby", "dv/mutants/miter_occ.sby",
             "dv/mutants/miter_topup_channels.sby", "dv/mutants/miter_hold.sby",
             "dv/mutants/miter_xmask.sby", "dv/mutants/miter_ijtag.sby",
             "dv/mutants/miter_bus_port.sby", "dv/mutants/miter_tp.sby",
             "dv/mutants/miter_sched_regs.sby", "dv/mutants/miter_mem.sby"}

# ============================================================================
# Files and their tests
# ============================================================================

CONTROL = ["amb_seq", "amb_seq_loop", "amb_seq_check", "amb_seq_wait", "amb_seq_report",
           "amb_seq_cmd", "amb_bisect",
           "amb_hs4", "amb_occ", "amb_hold", "amb_regs", "amb_regfile", "amb_status", "amb_mem",
           "amb_mem_arb", "amb_mask_fetch", "amb_decomp", "amb_tdr", "amb_tck_edge", "amb_sync",
           "amb_top", "amb_tp", "amb_ijtag", "amb_bus_port", "amb_regfile_tp", "amb_power",
           "amb_sched", "amb_sched_core", "amb_sched_regs", "amb_sched_rr"]
DATA = ["amb_prpg", "amb_shape", "amb_xmask", "amb_misr", "amb_pkg", "amb_xor_tree",
        "amb_sram_sp"]

# amb_poly_table.svh is generated, amb_assert.svh holds only check macros and
# amb_sched_pkg.sv no line that an operator applies to
DRAWN_TOTAL = 80
MINIMUM = 3

# Draws over the lines changed since a revision
SINCE_TOTAL = 16
SINCE_MINIMUM = 2

UNIT = "bash dv/mutants/unit.sh"
SEQ = f"{UNIT} amb_seq +seed=1"
PRPG = (f"{UNIT} amb_prpg -GPRPG_W=24 -GCHAINS=8 -GCHANNELS=8 -GGROUPS=8 -GLAYOUT=0 "
        "-GSESSIONS=3000 -GSEED=12")
XMASK = f"{UNIT} amb_xmask -GCHAINS=100 -GMISR_W=16 -GCHANNELS=3 -GSEED=14"
MISR = f"{UNIT} amb_misr -GMISR_W=65 -GINTERVALS=8 -GCHANNELS=8 -GSEED=24"
DECOMP = (f"{UNIT} amb_decomp -GCHAINS=40 -GPRPG_W=32 -GCHANNELS=2 -GSESSIONS=400 "
          "-GSEED=46")
REGS = f"{UNIT} amb_regs -GPRPG_W=40 -GGROUPS=3 -GSTORE_WORDS=1024 -GINTERVALS=40 +SEED=1"

# The odd build of the amb_regs testbench, the only one with three phases
# and test-point widths that are no multiple of a word
REGS_TP = (f"{UNIT} amb_regs -GPRPG_W=40 -GGROUPS=3 -GSTORE_WORDS=1024 -GINTERVALS=40 "
           "-GSE_PIPE=1 -GPHASES=3 -GTP_CTRL=40 -GTP_OBS=33 +SEED=1")
MEM = f"{UNIT} amb_mem -GSTORE_WORDS=512 +SEED=1"
SCHED = (f"{UNIT} amb_sched -GTILES=8 -GCOST_LIMIT=200 -GSYNC_STAGES=2 -GCYCLES=40000 "
         "+verilator+seed+1")
TOP_POWER = "bash dv/scripts/run_tests.sh dv/mutants/top_power.cfg"
TOP_BISECT = "bash dv/scripts/run_tests.sh dv/mutants/top_bisect.cfg"
TOP_PARITY = "bash dv/scripts/run_tests.sh dv/mutants/top_parity.cfg"

# Test of each file, one build of its unit testbench
TESTS = {
    "amb_seq": SEQ,
    "amb_seq_loop": SEQ,
    "amb_seq_check": SEQ,
    "amb_seq_wait": SEQ,
    "amb_seq_report": SEQ,
    "amb_seq_cmd": SEQ,
    "amb_bisect": f"{UNIT} amb_bisect -GMISR_W=16 -GSEED=2",
    "amb_hs4": SEQ,
    "amb_occ": f"{UNIT} amb_occ -GGROUPS=3 -GSEED=23",
    "amb_hold": f"{UNIT} amb_hold -GCHAINS=13 -GSEED=17 -GSESSIONS=60",
    "amb_regs": REGS,
    "amb_regfile": REGS,
    "amb_status": f"{UNIT} amb_status -GSEED=1",
    "amb_mem": MEM,
    "amb_mem_arb": MEM,
    "amb_sram_sp": f"{UNIT} amb_mem_macro -GSTORE_WORDS=2048 +SEED=1",
    "amb_mask_fetch": XMASK,
    "amb_xmask": XMASK,
    "amb_xor_tree": "bash dv/unit/amb_xor_tree/run.sh",
    "amb_prpg": PRPG,
    "amb_shape": PRPG,
    "amb_misr": MISR,
    "amb_decomp": DECOMP,
    "amb_tdr": f"{UNIT} amb_tdr -GTCK_DIV=8 -GSCANS=300 +verilator+seed+1",
    "amb_tck_edge": f"{UNIT} amb_tdr -GTCK_DIV=8 -GSCANS=300 +verilator+seed+1",
    "amb_sync": f"{UNIT} amb_sync -GSEED=1",
    "amb_top": "bash dv/scripts/run_tests.sh dv/mutants/top.cfg",
    "amb_tp": "bash dv/scripts/run_tests.sh dv/mutants/top_tp.cfg",
    "amb_ijtag": f"{UNIT} amb_ijtag -GTCK_HIGH=2 -GTCK_LOW=2 -GAFTER_BITS=2 +verilator+seed+1",
    "amb_bus_port": REGS_TP,
    "amb_regfile_tp": REGS_TP,
    "amb_power": TOP_POWER,
    "amb_sched": SCHED,
    "amb_sched_core": SCHED,
    "amb_sched_regs": SCHED,
    "amb_sched_rr": SCHED,
}

# Tests of the files that a feature's rows run in place of TESTS
TEST_SETS = {
    "power": {"amb_top": TOP_POWER},
    "parity": {"amb_top": TOP_PARITY},
    "bisect": {name: TOP_BISECT for name in ("amb_seq", "amb_seq_cmd", "amb_seq_loop",
                                              "amb_seq_check", "amb_seq_report",
                                              "amb_seq_wait", "amb_top")},
}

# Package functions by the unit whose testbench checks them independently
PACKAGE_TESTS = [
    (r"ceil_div", MISR),
    (r"warmup_table|subword_table", DECOMP),
    (r"rotate_left|orbit_period|lowest_bit|compactor_column", XMASK),
    (r".", PRPG),
]

# ============================================================================
# Fixed operator list
# ============================================================================


def sub_first(pattern, replacement):
    def apply(text):
        if not re.search(pattern, text):
            return None
        return re.sub(pattern, replacement, text, count=1)
    return apply


def compare_le(text):
    # A <= is a comparison only inside parentheses, else it is an assignment
    for match in re.finditer(r"(?<![<>=!])<=", text):
        prefix = text[:match.start()]
        if prefix.count("(") > prefix.count(")"):
            return text[:match.start()] + "<" + text[match.end():]
    return None


# Name, function and kind of fault, in the order first drawn
OPERATORS = [
    ("eq", sub_first(r"==", "!="), None),
    ("ne", sub_first(r"!=", "=="), None),
    ("and", sub_first(r"&&", "||"), None),
    ("or", sub_first(r"\|\|", "&&"), None),
    ("bit-and", sub_first(r"(?<=\s)&(?=\s)", "|"), None),
    ("bit-or", sub_first(r"(?<=\s)\|(?=\s)", "&"), None),
    ("xor", sub_first(r"(?<=\s)\^(?=\s)", "|"), None),
    ("inc-bit", sub_first(r"\+ 1'b1", "- 1'b1"), None),
    ("inc", sub_first(r"\+ 1\b", "- 1"), None),
    ("one", sub_first(r"1'b1", "1'b0"), None),
    ("zero", sub_first(r"1'b0", "1'b1"), None),
    ("fill", sub_first(r"'0\b", "'1"), None),
    ("not", sub_first(r"!(?=[a-z(])", ""), None),
    ("invert", sub_first(r"~(?=[a-z(])", ""), None),
    ("lt", sub_first(r"(?<![<\s])\s<\s(?![<=])", " <= "), "off-by-one"),
    ("le", compare_le, "off-by-one"),
    ("gt", sub_first(r"(?<![>\-=\s])\s>\s(?![>=])", " >= "), "off-by-one"),
    ("ge", sub_first(r"\s>=\s", " > "), "off-by-one"),
    ("plus-one", sub_first(r"\+(\s?)1(?![\w'.])", r"+\g<1>2"), "off-by-one"),
    ("minus-one", sub_first(r"(?<=[\w)\]])(\s?)-(\s?)1(?![\w'.])", r"\g<1>-\g<2>2"),
     "off-by-one"),
    ("tie-low", sub_first(r"^(\s*\.\w+_i\s*)\((?!'0\)).*\)(,?)\s*$", r"\g<1>('0)\g<2>"), None),
]

SKIP = re.compile(r"^\s*(//|`|input|output|logic|localparam|parameter|import|typedef|"
                  r"module|endmodule|end|begin|else\s*$|case|endcase|default:\s*;|"
                  r"genvar|function|endfunction|\)|\(|for\s)")

DECLARATION = re.compile(r"^\s*[a-z_][\w:]*(\s+(signed|unsigned))?(\s*\[[^\]]*\])*\s+"
                         r"[a-z_]\w*(\s*\[[^\]]*\])*(\s*,\s*[a-z_]\w*)*\s*;\s*(//.*)?$")

RESET_START = re.compile(r"^\s*if \(!rst_ni\)")

# Lines by which a top-level test has ended of itself or reported an error
VERDICT = re.compile(r"^(PASS |FAIL )|\] ERROR |%Error|%Fatal|Assertion failed", re.M)

# Last line that run_tests.sh adds to the log of a test it stopped
STOPPED = re.compile(r"^STOPPED by (.*), without a verdict$", re.M)


# ============================================================================
# Table
# ============================================================================


def read_table(path=TABLE):
    if not path.exists():
        return []
    with path.open() as handle:
        lines = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(lines, delimiter="\t"))


def write_table(rows, path=TABLE, header=HEADER, fields=FIELDS):
    path.parent.mkdir(parents=True, exist_ok=True)
    with path.open("w", newline="") as handle:
        handle.write(header)
        writer = csv.DictWriter(handle, fields, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def drop(selected, reason):
    """Moves rows that do not build, or whose line is gone, to the dropped list."""
    rows = read_table()
    dropped = read_table(DROPPED)
    for row in rows:
        if row["id"] in selected:
            dropped.append(dict(row, reason=reason))
    write_table([row for row in rows if row["id"] not in selected])
    write_table(dropped, DROPPED, "# Mutants taken out of the table, never drawn again\n",
                FIELDS + ["reason"])


# ============================================================================
# Draw
# ============================================================================


def reset_lines(lines):
    """Line numbers of every `if (!rst_ni)` and the branch below it."""
    found = set()
    for number, text in enumerate(lines, 1):
        if not RESET_START.match(text):
            continue
        found.add(number)
        indent = len(text) - len(text.lstrip())
        for offset, body in enumerate(lines[number:], number + 1):
            if body.strip() and len(body) - len(body.lstrip()) <= indent:
                break
            found.add(offset)
    return found


def candidates(name):
    path = ROOT / "rtl" / f"{name}.sv"
    lines = path.read_text().splitlines()
    result = []
    in_check = False
    in_macro = 0
    for number, text in enumerate(lines, 1):
        if "ifndef SYNTHESIS" in text:
            in_check = True
        elif in_check and ("`endif" in text or "`else" in text):
            in_check = False
        if "`AMB_" in text or in_macro:
            in_macro += text.count("(") - text.count(")")
            continue
        if in_check or SKIP.match(text) or DECLARATION.match(text) or not text.strip():
            continue
        # Elaboration checks only stop a bad build
        following = lines[number] if number < len(lines) else ""
        if "g_bad" in text or "g_bad" in following or "$error" in text:
            continue
        if any(apply(text) for _, apply, _ in OPERATORS):
            result.append(f"{name}.sv:{number}")
    return result


def shuf(lines, count, seed):
    source = BUILD / "seeds" / f"seed-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines), capture_output=True, text=True, check=True)
    return result.stdout.split()


def mutate(text, seed):
    names = [name for name, apply, _ in OPERATORS if apply(text)]
    if not names:
        return None, None
    chosen = shuf(names, 1, seed)[0]
    for name, apply, kind in OPERATORS:
        if name == chosen:
            return apply(text), kind
    return None, None


def package_test(lines, number):
    for index in range(number - 1, -1, -1):
        match = re.match(r"\s*function automatic \S+ (\w+)", lines[index])
        if match:
            for pattern, test in PACKAGE_TESTS:
                if re.search(pattern, match.group(1)):
                    return test
    return PACKAGE_TESTS[-1][1]


def quotas():
    sizes = {name: len((ROOT / "rtl" / f"{name}.sv").read_text().splitlines())
             for name in CONTROL + DATA}
    total = sum(sizes.values())
    return {name: max(MINIMUM, round(DRAWN_TOTAL * size / total))
            for name, size in sizes.items()}


def blamed_lines(name, revision, commits):
    """Line numbers of rtl/<name>.sv that git blame gives to one of commits."""
    result = subprocess.run(["git", "blame", "-l", "-s", "-n", f"{revision}..", "--",
                             f"rtl/{name}.sv"], cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"git blame of rtl/{name}.sv failed: {result.stderr.strip()}")
    found = set()
    # Each line reads: commit, line in that commit, line now, then the text.
    # A boundary commit loses its last digit to the caret.
    for text in result.stdout.splitlines():
        match = re.match(r"\^?([0-9a-f]{39,40})\s+\d+\s+(\d+)\)", text)
        if not match:
            sys.exit(f"unparsed git blame line of rtl/{name}.sv: {text}")
        if match.group(1) in commits:
            found.add(int(match.group(2)))
    return found


def full_commits(revisions):
    result = subprocess.run(["git", "rev-parse", *revisions], cwd=ROOT, capture_output=True,
                            text=True)
    if result.returncode != 0:
        sys.exit(f"git rev-parse failed: {result.stderr.strip()}")
    return set(result.stdout.split())


def changed_lines(revision):
    """Line numbers of each file of rtl/ that git diff marks as added since revision.

    An added line whose text, with its white space collapsed, is also removed
    somewhere in the same diff has only moved, for example into a module split
    out of another, so it is left out.
    """
    result = subprocess.run(["git", "diff", "-U0", "--no-color", "--no-ext-diff", revision,
                             "--", "rtl/"], cwd=ROOT, capture_output=True, text=True)
    if result.returncode != 0:
        sys.exit(f"git diff {revision} failed: {result.stderr.strip()}")
    added = {}
    removed = set()
    name = None
    number = 0
    in_header = False
    for text in result.stdout.splitlines():
        if text.startswith("diff --git "):
            in_header = True
            name = None
        elif in_header and text.startswith("+++ "):
            match = re.match(r"\+\+\+ b/rtl/(\S+)\.sv$", text)
            name = match.group(1) if match else None
        elif text.startswith("@@"):
            in_header = False
            number = int(re.match(r"@@ -\S+ \+(\d+)", text).group(1))
        elif in_header:
            continue
        elif text.startswith("+"):
            if name:
                added.setdefault(name, []).append((number, " ".join(text[1:].split())))
            number += 1
        elif text.startswith("-"):
            removed.add(" ".join(text[1:].split()))
    return {name: {number for number, text in lines if text not in removed}
            for name, lines in added.items()}


def since_quotas(pools):
    total = sum(len(pool) for pool in pools.values())
    return {name: min(len(pool), max(SINCE_MINIMUM, round(SINCE_TOTAL * len(pool) / total)))
            for name, pool in pools.items() if pool}


def draw_lines(rows, taken, name, count, pool, tests):
    """Appends up to count rows drawn with shuf from the candidate lines in pool."""
    lines = (ROOT / "rtl" / f"{name}.sv").read_text().splitlines()
    resets = reset_lines(lines)
    for item in shuf(pool, count, f"amble-{name}-{len(rows)}"):
        file_name, line = item.split(":")
        text = lines[int(line) - 1]
        new, kind = mutate(text, f"amble-{item}")
        if new is None:
            continue
        if int(line) in resets:
            kind = "reset"
        elif kind is None:
            kind = "control" if name in CONTROL else "data"
        test = package_test(lines, int(line)) if name == "amb_pkg" else tests[name]
        next_id = max((int(row["id"][1:]) for row in rows + read_table(DROPPED)),
                      default=0) + 1
        rows.append({
            "id": f"M{next_id:02d}", "file": file_name, "line": line, "kind": kind,
            "old": text.strip(), "new": new.strip(), "test": test, "waiver": "",
        })
        taken.add((file_name, line))


def draw(since=None, files=None, without=(), test_set=None):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows + read_table(DROPPED)}
    tests = dict(TESTS, **TEST_SETS[test_set]) if test_set else TESTS
    if since:
        changed = changed_lines(since)
        names = [name for name in CONTROL + DATA if not files or name in files]
        if without:
            commits = full_commits(without)
            for name in names:
                changed[name] = changed.get(name, set()) - blamed_lines(name, since, commits)
        every = {name: [item for item in candidates(name)
                        if int(item.split(":")[1]) in changed.get(name, set())]
                 for name in names}
        limits = since_quotas(every)
    else:
        every = {name: candidates(name) for name in CONTROL + DATA}
        limits = quotas()
    for name, quota in sorted(limits.items()):
        if since:
            have = sum(1 for row in rows if f"{row['file']}:{row['line']}" in every[name])
        else:
            have = sum(1 for row in rows if row["file"] == f"{name}.sv")
        if have >= quota:
            continue
        pool = [item for item in every[name] if tuple(item.split(":")) not in taken]
        draw_lines(rows, taken, name, quota - have, pool, tests)
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


# ============================================================================
# Run
# ============================================================================


def proof_of(row):
    match = re.match(r"proved equivalent by (\S+)", row["waiver"])
    return match.group(1) if match else None


# CPU seconds of each row's process tree, by row id
ROW_CPU = {}


def wait_counted(process, seconds, row):
    """Waits for a process like Popen.wait and books its CPU seconds to the row."""
    deadline = time.monotonic() + seconds
    while True:
        pid, status, usage = os.wait4(process.pid, os.WNOHANG)
        if pid:
            process.returncode = os.waitstatus_to_exitcode(status)
            ROW_CPU[row["id"]] = ROW_CPU.get(row["id"], 0) + usage.ru_utime + usage.ru_stime
            return process.returncode
        if time.monotonic() > deadline:
            raise subprocess.TimeoutExpired(process.args, seconds)
        time.sleep(0.5)


def prove(row, script):
    """Runs the SymbiYosys miter script on the original and the mutated file."""
    work = BUILD / "proofs" / row["id"]
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    sby = ROOT / script
    if not sby.exists():
        return "FAIL", f"proof {script} not found"
    text = sby.read_text()
    files = re.search(r"^\[files\]\n(.*?)(^\[|\Z)", text, re.M | re.S).group(1).split()
    for name in files:
        for folder in (ROOT / "rtl", sby.parent):
            if (folder / name).exists():
                shutil.copy(folder / name, work / name)
                break
    lines = (ROOT / "rtl" / row["file"]).read_text().splitlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "FAIL", "line gone"
    lines[index] = lines[index].replace(row["old"], row["new"])
    module = row["file"][:-3]
    mutant = re.sub(rf"^(module|package) {module}\b", rf"\1 {module}_mutant", "\n".join(lines) + "\n",
                    count=1, flags=re.M)
    (work / "mutant.sv").write_text(mutant)
    missing = [name for name in files if not (work / name).exists()]
    if missing:
        return "FAIL", f"proof files missing: {' '.join(missing)}"
    shutil.copy(sby, work / sby.name)
    env = dict(os.environ, TMPDIR="/tmp", TERM=os.environ.get("TERM") or "xterm")
    log = work / "sby.log"
    with log.open("w") as handle:
        proof = subprocess.Popen(["sby", "-f", sby.name], cwd=work, env=env, stdout=handle,
                                 stderr=subprocess.STDOUT, start_new_session=True)
        try:
            wait_counted(proof, PROOF_SECONDS, row)
        except subprocess.TimeoutExpired:
            os.killpg(proof.pid, signal.SIGKILL)
            proof.wait()
            return "FAIL", f"proof {script} timed out after {PROOF_SECONDS} s, undecided"
    output = log.read_text(errors="replace")
    if proof.returncode == 0 and "DONE (PASS" in output:
        return "PASS", f"proved equivalent by {script}"
    verdict = re.findall(r"DONE \((\w+)", output)
    return "FAIL", f"proof {script} ended {verdict[-1] if verdict else 'without a verdict'}, see {log}"


def run_one(row):
    # Each copy with its builds takes about half a gigabyte, so only the log
    # is kept once the row has run
    work = BUILD / row["id"]
    start = time.monotonic()
    try:
        verdict, reason = run_row(row, work)
        return verdict, (f"{reason} ({time.monotonic() - start:.0f} s, "
                         f"{ROW_CPU.get(row['id'], 0):.0f} CPU s)")
    finally:
        log = work / "test.log"
        if log.exists():
            shutil.copy(log, BUILD / f"{row['id']}.log")
        shutil.rmtree(work, ignore_errors=True)


def run_row(row, work):
    # A proved row needs no copy of the tree, only its line in place
    if proof_of(row):
        lines = (ROOT / "rtl" / row["file"]).read_text().splitlines()
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            return "FAIL", "line gone"
        if proof_of(row) in CI_PROOFS:
            return prove(row, proof_of(row))
        return "KNOWN", f"{row['waiver']}, re-run outside CI by make mutants-proofs"
    shutil.rmtree(work, ignore_errors=True)
    work.mkdir(parents=True)
    for item in ("rtl", "dv", "scripts", "syn"):
        shutil.copytree(ROOT / item, work / item)
    shutil.copy(ROOT / "Makefile", work / "Makefile")
    path = work / "rtl" / row["file"]
    lines = path.read_text().splitlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return "FAIL", "line gone"
    lines[index] = lines[index].replace(row["old"], row["new"])
    path.write_text("\n".join(lines) + "\n")
    # Top-level builds keep each module apart, as dv/mutants/unit.sh does.
    # Compile slots stay in the outer build folder, shared by every row.
    env = dict(os.environ, BUILD_DIR=str(work / "build"), TB_EXTRA_FLAGS="-fno-inline")
    env.setdefault("AMB_COMPILE_LOCKS", str(BUILD.parent / "compile-slots"))
    log = work / "test.log"
    with log.open("w") as handle:
        test = subprocess.Popen(row["test"], shell=True, cwd=work, env=env, stdout=handle,
                                stderr=subprocess.STDOUT, start_new_session=True)
        try:
            returncode = wait_counted(test, ROW_SECONDS, row)
        except subprocess.TimeoutExpired:
            os.killpg(test.pid, signal.SIGKILL)
            test.wait()
            return "FAIL", f"time-out after {ROW_SECONDS} s, not a kill"
    output = log.read_text(errors="replace")
    failures = re.findall(r"^FAIL .*$", output, re.M)
    unbuilt = [line for line in failures if "(build" in line]
    logs = work / "build" / "tb" / "logs"
    if logs.is_dir():
        unbuilt += [log.name for log in logs.glob("*.log")
                    if log.read_text(errors="replace").startswith("build failed")]
    if unbuilt:
        return "FAIL", f"does not build ({len(unbuilt)} builds or tests)"

    # A top-level test stopped by a limit of run_tests.sh or by a signal from
    # outside, such as the kernel's out-of-memory kill, leaves a log without a
    # verdict, which is no kill
    if logs.is_dir() and failures:
        failed = {match.group(1) for match in re.finditer(r"^FAIL (\S+)", output, re.M)}
        stopped = {}
        for log in logs.glob("*.log"):
            text = log.read_text(errors="replace")
            if not VERDICT.search(text):
                reason = STOPPED.search(text)
                stopped[log.name[:-4]] = (f"stopped by {reason.group(1)}" if reason
                                          else "no limit or signal")
        if failed <= set(stopped):
            reasons = "; ".join(sorted({stopped[name] for name in failed}))
            return "FAIL", (f"{len(failed)} top-level tests ended without a verdict ({reasons}), "
                            "not a kill")
    if returncode != 0 or failures:
        return "PASS", "killed"
    if row["waiver"]:
        return "KNOWN", f"survived, waived: {row['waiver']}"
    return "FAIL", "survived"


def testbench(test):
    """The build that a row's test makes: the unit command, or the top-level builds."""
    if "run_tests.sh" not in test:
        return test
    listed = ROOT / test.split()[-1]
    lines = listed.read_text().splitlines() if listed.exists() else []
    return "top " + " ".join(sorted({line.split()[1] for line in lines
                                     if line.strip() and not line.startswith("#")}))


def run(selected, sample=False):
    rows = [row for row in read_table() if not selected or row["id"] in selected]
    if not rows:
        print("FAIL mutants (empty table)")
        return 1
    if sample:
        total = len(rows)
        rows = rows[::SAMPLE_STEP]
        print(f"INFO mutants: sample of {len(rows)} of {total} rows, every third row; "
              "make mutants runs all", flush=True)
    jobs = int(os.environ.get("MUTANT_JOBS") or len(os.sched_getaffinity(0)))
    start = time.monotonic()

    # The first row of each testbench fills the compiler cache, and the other
    # rows of that testbench wait for it. Top-level rows go last. They are the
    # largest builds, and by then the test step, which runs beside this one
    # at a higher priority, has usually ended.
    leaders = {}
    order = []
    for index, row in enumerate(rows):
        bench = testbench(row["test"])
        order.append(("run_tests.sh" in row["test"], bench in leaders, index))
        if not proof_of(row):
            leaders.setdefault(bench, index)
    built = {bench: threading.Event() for bench in leaders}

    def run_in_turn(index):
        row = rows[index]
        bench = testbench(row["test"])
        if proof_of(row):
            return run_one(row)
        if leaders[bench] != index:
            built[bench].wait()
            return run_one(row)
        try:
            return run_one(row)
        finally:
            built[bench].set()

    # The pool starts rows in the order given, so a leader always starts
    # before the rows that wait for it
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {index: pool.submit(run_in_turn, index) for _, _, index in sorted(order)}
        for index, row in enumerate(rows):
            verdict, reason = futures[index].result()
            print(f"{verdict} mutant-{row['id']} {row['file']}:{row['line']} {reason}", flush=True)
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    print(f"{len(rows)} mutants in {time.monotonic() - start:.0f} s with {jobs} jobs, "
          f"{usage.ru_utime + usage.ru_stime:.0f} CPU seconds")
    return 0


def prove_rows(arguments):
    """prove [ID [SCRIPT]]: every proved row, or one row against any script."""
    rows = read_table()
    if len(arguments) == 2 and arguments[1].endswith(".sby"):
        chosen = [(row, arguments[1]) for row in rows if row["id"] == arguments[0]]
    else:
        chosen = [(row, proof_of(row)) for row in rows
                  if proof_of(row) and (not arguments or row["id"] in arguments)]
    if not chosen:
        print("FAIL mutant proofs (no proved rows)")
        return 1
    failed = 0
    for row, script in chosen:
        verdict, reason = prove(row, script)
        failed += verdict != "PASS"
        print(f"{verdict} mutant-{row['id']} {row['file']}:{row['line']} {reason}", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) < 2 or sys.argv[1] not in ("draw", "run", "prove", "drop"):
        sys.exit("usage: mutants.py draw [--since REV [--files NAME,...] [--without REV,...] "
                 "[--tests SET]] | run [--sample | ID ...] | prove [ID [SCRIPT]] | "
                 "drop REASON ID ...")
    if sys.argv[1] == "draw":
        usage = "usage: mutants.py draw [--since REV [--files NAME,...] [--without REV,...] " \
                "[--tests SET]]"
        options = dict(zip(sys.argv[2::2], sys.argv[3::2]))
        if len(sys.argv) % 2 or not set(options) <= {"--since", "--files", "--without", "--tests"}:
            sys.exit(usage)
        if options and "--since" not in options:
            sys.exit(usage)
        if options.get("--tests") not in (None, *TEST_SETS):
            sys.exit(f"unknown test set {options['--tests']}, known: {' '.join(TEST_SETS)}")
        files = options["--files"].split(",") if "--files" in options else None
        unknown = [name for name in files or [] if name not in CONTROL + DATA]
        if unknown:
            sys.exit(f"no drawn file {' '.join(unknown)}")
        draw(options.get("--since"), files,
             options["--without"].split(",") if "--without" in options else (),
             options.get("--tests"))
    elif sys.argv[1] == "drop":
        drop(sys.argv[3:], sys.argv[2])
    elif sys.argv[1] == "prove":
        sys.exit(prove_rows(sys.argv[2:]))
    elif sys.argv[2:] == ["--sample"]:
        sys.exit(run([], sample=True))
    elif any(argument.startswith("-") for argument in sys.argv[2:]):
        sys.exit("usage: mutants.py run [--sample | ID ...]")
    else:
        sys.exit(run(sys.argv[2:]))
