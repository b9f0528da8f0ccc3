#!/usr/bin/env python3
# ============================================================================
# checker_mutants.py : deliberate testbench bugs the checkers must catch
# ============================================================================

import argparse
import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
MODES = {"sa", "loc", "los"}


def read_table(path):
    """Rows of the table; a malformed row stops the run."""
    rows = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.rstrip("\n")
            if not line.strip() or line.startswith("#"):
                continue
            fields = line.split("\t")
            if len(fields) < 9:
                sys.exit(f"{path}:{number}: {len(fields)} fields, at least 9 needed")
            row = dict(zip(("id", "build", "mode", "test", "seed", "file", "old", "new"), fields[:8]))
            row["expected"] = fields[8:]
            if row["mode"] not in MODES:
                sys.exit(f"{path}:{number}: mode {row['mode']} is not sa, loc or los")
            if any(row["id"] == other["id"] for other in rows):
                sys.exit(f"{path}:{number}: id {row['id']} repeated")
            rows.append(row)
    return rows


def make_tree(folder, snapshot):
    """A tree whose dv/tb is a copy and whose other folders point at the project."""
    os.makedirs(os.path.join(folder, "dv"))
    os.symlink(os.path.join(ROOT, "rtl"), os.path.join(folder, "rtl"))
    for name in ("ijtag", "model", "tests"):
        os.symlink(os.path.join(ROOT, "dv", name), os.path.join(folder, "dv", name))
    shutil.copytree(snapshot, os.path.join(folder, "dv", "tb"))


def apply(folder, row):
    """Replaces the old text on the one line that holds it; returns an error or None."""
    path = os.path.join(folder, "dv", "tb", row["file"])
    with open(path, encoding="utf-8") as handle:
        lines = handle.readlines()
    hits = [i for i, line in enumerate(lines) if row["old"] in line]
    if len(hits) != 1:
        return f"old text found on {len(hits)} lines of {row['file']}"
    lines[hits[0]] = lines[hits[0]].replace(row["old"], row["new"])
    with open(path, "w", encoding="utf-8") as handle:
        handle.writelines(lines)
    return None


def build(folder, build_dir, config, log):
    binary = os.path.join(build_dir, "tb", config, "Vamb_tb_top")
    command = ["make", "--no-print-directory", "-f", os.path.join(folder, "dv", "tb", "tb.mk"),
               f"BUILD_DIR={build_dir}", f"TB_JOBS={os.environ.get('TB_JOBS', '2')}", binary]
    with open(log, "w", encoding="utf-8") as handle:
        result = subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, check=False)
    if result.returncode == 0 and os.path.exists(binary):
        return binary

    # Verilator's own log goes with the build folder, so its end is kept
    inner = os.path.join(build_dir, "tb", config, "build.log")
    if os.path.exists(inner):
        with open(inner, encoding="utf-8", errors="replace") as source:
            tail = source.readlines()[-40:]
        with open(log, "a", encoding="utf-8") as handle:
            handle.write(f"exit status {result.returncode}, end of {inner}:\n")
            handle.writelines(tail)
    return None


def run(binary, row, log, limit):
    """Verdict of one test run: PASS, FAIL or TIMEOUT."""
    command = [binary, f"+TEST={row['test']}", f"+SEED={row['seed']}", "+verilator+quiet",
               f"+CAPTURE_MODE={row['mode']}"]
    with open(log, "w", encoding="utf-8") as handle:
        try:
            subprocess.run(command, stdout=handle, stderr=subprocess.STDOUT, timeout=limit,
                           check=False)
        except subprocess.TimeoutExpired:
            return "TIMEOUT"
    with open(log, encoding="utf-8", errors="replace") as handle:
        text = handle.read()
    passed = re.search(rf"^PASS {re.escape(row['test'])}$", text, re.M)
    failed = re.search(r"^FAIL ", text, re.M)
    return "PASS" if passed and not failed else "FAIL"


def first_errors(log, count=2):
    with open(log, encoding="utf-8", errors="replace") as handle:
        errors = [line.strip() for line in handle if " ERROR " in line]
    return errors[:count]


def main():
    parser = argparse.ArgumentParser(description="runs deliberate testbench bugs against the checkers")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "tb", "checker_mutants.tsv"))
    parser.add_argument("--only", default=os.environ.get("MUTANTS", ""),
                        help="comma-separated ids, or builds prefixed with build= (all rows when empty)")
    parser.add_argument("--limit", type=int, default=int(os.environ.get("MUTANT_LIMIT", "900")),
                        help="seconds per test run")
    args = parser.parse_args()

    rows = read_table(args.table)
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted or f"build={row['build']}" in wanted]
    if not rows:
        sys.exit("no rows selected")
    out = os.path.join(os.environ.get("BUILD_DIR", os.path.join(ROOT, "build")), "tb-mutants")
    os.makedirs(out, exist_ok=True)
    work = tempfile.mkdtemp(prefix="amb-tb-mutants-", dir=os.environ.get("TMPDIR", "/tmp"))
    results = []
    try:
        # The testbench is copied once, so that edits during the run do not mix in
        snapshot = os.path.join(work, "snapshot")
        shutil.copytree(os.path.join(ROOT, "dv", "tb"), snapshot)

        # Every test and mode must pass on the unchanged copy first
        controls = {}
        for config in sorted({row["build"] for row in rows}):
            folder = os.path.join(work, f"control-{config}")
            make_tree(folder, snapshot)
            build_dir = os.path.join(out, f"control-{config}")
            binary = build(folder, build_dir, config, os.path.join(out, f"control-{config}.build.log"))
            for row in rows:
                key = (row["build"], row["mode"], row["test"], row["seed"])
                if row["build"] != config or key in controls:
                    continue
                log = os.path.join(out, f"control-{config}-{row['test']}-{row['mode']}-{row['seed']}.log")
                controls[key] = run(binary, row, log, args.limit) if binary else "BUILD FAILED"
                print(f"control {config} {row['test']} {row['mode']} seed {row['seed']}: {controls[key]}",
                      flush=True)
            shutil.rmtree(build_dir, ignore_errors=True)

        for row in rows:
            key = (row["build"], row["mode"], row["test"], row["seed"])
            if controls[key] != "PASS":
                results.append((row, "NOT RUN", f"control {controls[key]}"))
                print(f"{row['id']}: not run, the unchanged copy gives {controls[key]}", flush=True)
                continue
            folder = os.path.join(work, row["id"])
            make_tree(folder, snapshot)
            error = apply(folder, row)
            if error:
                results.append((row, "NOT APPLIED", error))
                print(f"{row['id']}: {error}", flush=True)
                continue
            build_dir = os.path.join(out, row["id"])
            log = os.path.join(out, f"{row['id']}.log")
            binary = build(folder, build_dir, row["build"], os.path.join(out, f"{row['id']}.build.log"))
            if not binary:
                results.append((row, "BUILD FAILED", os.path.join(out, f"{row['id']}.build.log")))
            else:
                verdict = run(binary, row, log, args.limit)
                with open(log, encoding="utf-8", errors="replace") as handle:
                    text = handle.read()
                missing = [pattern for pattern in row["expected"] if not re.search(pattern, text)]
                if verdict == "PASS":
                    results.append((row, "SURVIVED", ""))
                elif missing:
                    results.append((row, "OTHER FAILURE", "missing: " + " / ".join(missing)))
                else:
                    results.append((row, "CAUGHT", " | ".join(first_errors(log))))
            shutil.rmtree(build_dir, ignore_errors=True)
            shutil.rmtree(folder, ignore_errors=True)
            print(f"{row['id']}: {results[-1][1]} {results[-1][2]}", flush=True)
    finally:
        shutil.rmtree(work, ignore_errors=True)

    # Summary
    print()
    print(f"{'id':<24} {'mode':<4} {'build':<7} {'test':<20} verdict")
    for row, verdict, detail in results:
        print(f"{row['id']:<24} {row['mode']:<4} {row['build']:<7} {row['test']:<20} {verdict}")
    caught = sum(1 for _, verdict, _ in results if verdict == "CAUGHT")
    print(f"{caught} of {len(results)} caught by the expected checker; logs in {out}")
    return 0 if caught == len(results) else 1


if __name__ == "__main__":
    sys.exit(main())
