#!/usr/bin/env python3
# ============================================================================
# mutants.py : draws and runs one-line RTL mutants
# ============================================================================
"""One-line RTL faults, applied to a copy of rtl/ and run against a test.

draw   adds rows to dv/mutants/mutants.tsv: lines drawn with shuf from the
       units, half from control files, each given the first operator of the
       fixed list that applies to it. Existing rows are never redrawn.
run    applies each row to a copy of the tree in build/mutants/<id> and runs
       the row's test there. A killed mutant prints PASS, a
       survivor FAIL, a waived survivor KNOWN. A row that no longer builds
       or whose line is gone prints FAIL, because it was not killed by a test.
"""
import csv
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
FIELDS = ["id", "file", "line", "kind", "old", "new", "test", "waiver"]

CONTROL = ["amb_seq", "amb_seq_loop", "amb_hs4", "amb_occ", "amb_hold", "amb_regs",
           "amb_regfile", "amb_status", "amb_mem", "amb_mem_arb", "amb_mask_fetch",
           "amb_decomp"]
DATA = ["amb_prpg", "amb_shape", "amb_xmask", "amb_misr"]

# Fixed operator list, tried in this order
OPERATORS = [
    (r"==", "!="),
    (r"!=", "=="),
    (r"&&", "||"),
    (r"\|\|", "&&"),
    (r"(?<=\s)&(?=\s)", "|"),
    (r"(?<=\s)\|(?=\s)", "&"),
    (r"(?<=\s)\^(?=\s)", "|"),
    (r"\+ 1'b1", "- 1'b1"),
    (r"\+ 1\b", "- 1"),
    (r"1'b1", "1'b0"),
    (r"1'b0", "1'b1"),
    (r"'0\b", "'1"),
    (r"!(?=[a-z(])", ""),
    (r"~(?=[a-z(])", ""),
]

SKIP = re.compile(r"^\s*(//|`|input|output|logic|localparam|parameter|import|typedef|"
                  r"module|endmodule|end|begin|else\s*$|case|endcase|default:\s*;|"
                  r"genvar|function|endfunction|return|\)|\(|for\s)")

# Unit test that covers each file
TESTS = {
    "amb_seq": "bash dv/unit/amb_seq/run.sh",
    "amb_seq_loop": "bash dv/unit/amb_seq/run.sh",
    "amb_hs4": "bash dv/unit/amb_seq/run.sh",
    "amb_occ": "bash dv/unit/amb_occ/run.sh",
    "amb_hold": "bash dv/unit/amb_hold/run.sh",
    "amb_regs": "bash dv/unit/amb_regs/run.sh",
    "amb_regfile": "bash dv/unit/amb_regs/run.sh",
    "amb_status": "bash dv/unit/amb_regs/run.sh",
    "amb_mem": "bash dv/unit/amb_mem/run.sh",
    "amb_mem_arb": "bash dv/unit/amb_mem/run.sh",
    "amb_mask_fetch": "bash dv/unit/amb_xmask/run.sh",
    "amb_prpg": "bash dv/unit/amb_prpg/run.sh",
    "amb_shape": "bash dv/unit/amb_prpg/run.sh",
    "amb_xmask": "bash dv/unit/amb_xmask/run.sh",
    "amb_misr": "bash dv/unit/amb_misr/run.sh",
    "amb_decomp": "bash dv/unit/amb_decomp/run.sh",
}


def read_table():
    if not TABLE.exists():
        return []
    with TABLE.open() as handle:
        return list(csv.DictReader(handle, delimiter="\t"))


def write_table(rows):
    TABLE.parent.mkdir(parents=True, exist_ok=True)
    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def candidates(names):
    lines = []
    for name in names:
        path = ROOT / "rtl" / f"{name}.sv"
        if not path.exists():
            continue
        in_check = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if "ifndef SYNTHESIS" in text:
                in_check = True
            elif in_check and ("`endif" in text or "`else" in text):
                in_check = False
            if in_check or SKIP.match(text) or "AMB_" in text or not text.strip():
                continue
            if any(re.search(pattern, text) for pattern, _ in OPERATORS):
                lines.append(f"{name}.sv:{number}")
    return lines


def shuf(lines, count, seed):
    source = ROOT / "build" / "mutants" / f"seed-{seed}"
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines), capture_output=True, text=True, check=True)
    return result.stdout.split()


def mutate(text):
    for pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return re.sub(pattern, replacement, text, count=1)
    return None


def draw(count):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    per_kind = count // 2
    for kind, names in (("control", CONTROL), ("data", DATA)):
        pool = [item for item in candidates(names) if tuple(item.split(":")) not in taken]
        for item in shuf(pool, per_kind, f"amble-{kind}-{len(rows)}"):
            file_name, line = item.split(":")
            text = (ROOT / "rtl" / file_name).read_text().splitlines()[int(line) - 1]
            new = mutate(text)
            if new is None:
                continue
            next_id = max((int(row["id"][1:]) for row in rows), default=0) + 1
            rows.append({
                "id": f"M{next_id:02d}", "file": file_name, "line": line, "kind": kind,
                "old": text.strip(), "new": new.strip(),
                "test": TESTS[file_name[:-3]], "waiver": "",
            })
    write_table(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")


def run_one(row):
    work = ROOT / "build" / "mutants" / row["id"]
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
    env = dict(os.environ, BUILD_DIR=str(work / "build"))
    result = subprocess.run(row["test"], shell=True, cwd=work, env=env,
                            capture_output=True, text=True)
    output = result.stdout + result.stderr
    (work / "test.log").write_text(output)
    failures = re.findall(r"^FAIL .*$", output, re.M)
    if failures and all("(build" in line for line in failures):
        return "FAIL", "does not build"
    if result.returncode != 0 or failures:
        return "PASS", "killed"
    if row["waiver"]:
        return "KNOWN", f"survived, waived: {row['waiver']}"
    return "FAIL", "survived"


def run(selected):
    rows = [row for row in read_table() if not selected or row["id"] in selected]
    if not rows:
        print("FAIL mutants (empty table)")
        return 1
    jobs = int(os.environ.get("MUTANT_JOBS", "4"))
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, (verdict, reason) in zip(rows, pool.map(run_one, rows)):
            print(f"{verdict} mutant-{row['id']} {row['file']}:{row['line']} {reason}", flush=True)
    return 0


if __name__ == "__main__":
    if len(sys.argv) < 2 or sys.argv[1] not in ("draw", "run"):
        sys.exit("usage: mutants.py draw COUNT | run [ID ...]")
    if sys.argv[1] == "draw":
        draw(int(sys.argv[2]) if len(sys.argv) > 2 else 30)
    else:
        sys.exit(run(sys.argv[2:]))
