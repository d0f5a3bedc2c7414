#!/usr/bin/env python3
"""Apply each joined mutant to a copy of rtl/ and run its test."""

import argparse
import os
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
HERE = ROOT / "dv" / "mutants"
WORK = ROOT / "build" / "mutants"
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test"]
MAX_WAIVED = 2
PROOF = "python3 dv/mutants/run.py --equiv --ids "


def is_proof(row):
    """A row settled by an eqy proof names the proof's command as its test."""
    return row["test"].startswith(PROOF)


def read_list(path):
    """Entries of a small list file, one a line, with # comments."""
    if not path.exists():
        return []
    entries = []
    for line in path.read_text().split("\n"):
        line = line.split("#", 1)[0].strip()
        if line:
            entries.append(line)
    return entries


def read_table(path):
    rows = []
    for line in path.read_text().split("\n"):
        if not line or line.startswith("#"):
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        if len(fields) != len(COLUMNS):
            sys.exit(f"mutants: bad row in {path}: {line}")
        row = dict(zip(COLUMNS, fields))
        for key in ("old", "new"):
            row[key] = row[key].replace("\\t", "\t").replace("\\\\", "\\")
        rows.append(row)
    return rows


def run_tests(tests, env, timeout, log):
    """Run pytest node ids, returning its exit code or None on a time-out."""
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider"]
    command += tests.split()
    with open(log, "w") as out:
        process = subprocess.Popen(
            command,
            cwd=ROOT,
            env=env,
            stdout=out,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def apply_mutant(row, folder):
    """Copy rtl/ and change the one line; else say where its text went."""
    if folder.exists():
        shutil.rmtree(folder)
    folder.mkdir(parents=True)
    shutil.copytree(ROOT / "rtl", folder / "rtl")
    path = folder / row["file"]
    if not path.exists():
        return "line gone"
    lines = path.read_text().split("\n")
    number = int(row["line"])

    # a row whose text left its line is not run: the table must be
    # brought up to date first
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        matches = [index + 1 for index, line in enumerate(lines) if line.strip() == row["old"]]
        if len(matches) == 1:
            return f"moved to {matches[0]}"
        if matches:
            return f"moved, {len(matches)} candidates"
        return "line gone"
    indent = lines[number - 1][: len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new"]
    path.write_text("\n".join(lines))
    return None


def run_row(row, timeout, keep):
    """Result of one mutant: killed, survived, no build, timeout or line gone."""
    folder = WORK / row["id"]
    start = time.monotonic()
    moved = apply_mutant(row, folder)
    if moved:
        return row, moved, 0.0
    marker = folder / "build_failed"
    env = dict(os.environ)
    env["ZM_RTL_ROOT"] = str(folder / "rtl")
    env["ZM_SIM_BUILD"] = str(folder / "sim")
    env["ZM_BUILD_TAG"] = f"_m{row['id']}"
    env["ZM_BUILD_FAIL_FILE"] = str(marker)
    code = run_tests(row["test"], env, timeout, folder / "test.log")
    if code is None:
        result = "timeout"
    elif marker.exists():
        result = "no build"
    elif code == 0:
        result = "survived"
    elif code == 1:
        result = "killed"
    else:
        result = "no build"
    if not keep:
        shutil.rmtree(folder / "rtl", ignore_errors=True)
        shutil.rmtree(folder / "sim", ignore_errors=True)
    return row, result, time.monotonic() - start


def run_equiv(row, timeout, jobs):
    """Prove a row equivalent to the design with its eqy file."""
    folder = WORK / row["id"]
    moved = apply_mutant(row, folder)
    if moved:
        return row, moved, 0.0
    config = (HERE / "equiv" / f"{row['id']}.eqy").read_text()
    config = config.replace("{gold}", str(ROOT / "rtl")).replace("{gate}", str(folder / "rtl"))
    config = config.replace("{stubs}", str(HERE / "equiv"))
    eqy_file = folder / f"{row['id']}.eqy"
    eqy_file.write_text(config)
    start = time.monotonic()
    with open(folder / "eqy.log", "w") as out:
        process = subprocess.Popen(
            ["eqy", "-j", str(jobs), "-f", eqy_file.name],
            cwd=folder,
            stdout=out,
            stderr=subprocess.STDOUT,
            start_new_session=True,
        )
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return row, "timeout", time.monotonic() - start
    passed = code == 0 and "DONE (PASS" in (folder / "eqy.log").read_text()
    return row, "equivalent" if passed else "not proved", time.monotonic() - start


def baseline(tests, timeout):
    """Every test that a mutant relies on must pass on the real RTL first."""
    WORK.mkdir(parents=True, exist_ok=True)
    failed = []
    for index, test in enumerate(sorted(tests)):
        print(f"mutants: baseline {test}", flush=True)
        code = run_tests(test, dict(os.environ), timeout, WORK / f"baseline_{index}.log")
        if code != 0:
            failed.append(test)
    return failed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--table", type=Path, default=HERE / "mutants.tsv")
    parser.add_argument("--joined", type=Path, default=HERE / "joined.txt")
    parser.add_argument("--waived", type=Path, default=HERE / "waived.txt")
    parser.add_argument("--ids", nargs="*", help="run only these rows")
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", "2")))
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock seconds per row")
    parser.add_argument("--no-baseline", action="store_true")
    parser.add_argument("--keep", action="store_true", help="keep the mutant copies and builds")
    parser.add_argument("--equiv", action="store_true", help="run the eqy proofs of the proved rows instead")
    args = parser.parse_args()

    # pick the rows of joined units
    if not args.table.exists():
        sys.exit(f"mutants: no table {args.table}")
    joined = set(read_list(args.joined))
    rows = [row for row in read_table(args.table) if row["unit"] in joined]
    if args.ids:
        rows = [row for row in rows if row["id"] in args.ids]
    waived = {}
    for entry in read_list(args.waived):
        ident, _, reason = entry.partition(" ")
        if not reason.strip():
            sys.exit(f"mutants: waiver of {ident} has no reason")
        waived[ident] = reason.strip()
    if len(waived) > MAX_WAIVED:
        sys.exit(f"mutants: {len(waived)} waivers, at most {MAX_WAIVED} allowed")
    print(f"mutants: {len(rows)} rows of units {' '.join(sorted(joined))}", flush=True)

    # a proved row runs its eqy proof only with --equiv
    if args.equiv:
        failed = []
        proved = [row for row in rows if is_proof(row)]
        if not proved:
            sys.exit("mutants: no row to prove")
        for row in proved:
            print(f"mutants: {row['id']} eqy dv/mutants/equiv/{row['id']}.eqy", flush=True)
            row, result, seconds = run_equiv(row, args.timeout, args.jobs)
            print(f"mutants: {row['id']} {row['unit']:8s} {result} {seconds:6.0f} s", flush=True)
            if result != "equivalent":
                failed.append(row["id"])
        sys.exit(f"mutants: not shown equivalent: {' '.join(failed)}" if failed else 0)
    for row in [row for row in rows if is_proof(row)]:
        if not (HERE / "equiv" / f"{row['id']}.eqy").exists():
            sys.exit(f"mutants: row {row['id']} names a proof without dv/mutants/equiv/{row['id']}.eqy")
        print(f"mutants: {row['id']} proved equivalent: {row['test']}", flush=True)
    for row in [row for row in rows if row["id"] in waived]:
        print(f"mutants: {row['id']} waived: {waived[row['id']]}", flush=True)
    rows = [row for row in rows if row["id"] not in waived and not is_proof(row)]
    if not rows:
        sys.exit("mutants: no row to run")

    # check the tests on the real RTL
    if not args.no_baseline:
        failed = baseline({row["test"] for row in rows}, args.timeout)
        if failed:
            sys.exit(f"mutants: tests fail without a mutant: {' '.join(failed)}")

    # run the mutants
    results = []
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_row, row, args.timeout, args.keep) for row in rows]
        for future in futures:
            row, result, seconds = future.result()
            results.append((row, result, seconds))
            print(
                f"mutants: {row['id']} {row['unit']:8s} {result:9s} {seconds:6.0f} s "
                f"{row['file']}:{row['line']}",
                flush=True,
            )

    # print the table
    print()
    print(f"{'id':3s} {'unit':8s} {'class':8s} {'result':14s} {'time':>6s}  location")
    for row, result, seconds in results:
        note = " (waived)" if result == "survived" and row["id"] in waived else ""
        print(
            f"{row['id']:3s} {row['unit']:8s} {row['class']:8s} {result:14s} {seconds:5.0f}s  "
            f"{row['file']}:{row['line']}{note}"
        )
    counts = {}
    for _, result, _ in results:
        counts[result] = counts.get(result, 0) + 1
    survivors = [row["id"] for row, result, _ in results if result == "survived"]
    unwaived = [ident for ident in survivors if ident not in waived]
    timeouts = [row["id"] for row, result, _ in results if result == "timeout"]
    moved = [row["id"] for row, result, _ in results if result.startswith("moved")]
    for row, result, _ in results:
        if result in ("no build", "line gone"):
            print(f"mutants: row {row['id']} is to be removed from the table ({result})")
    if timeouts:
        print(f"mutants: timed out, no kill: {' '.join(timeouts)}")
    if moved:
        print(f"mutants: old text moved off its line, update the table: {' '.join(moved)}")
    if counts.get("line gone"):
        print(f"mutants: {counts['line gone']} line gone")
    print(
        f"mutants: {counts.get('killed', 0)} killed, {len(survivors)} survived, "
        f"{counts.get('no build', 0)} no build"
    )
    sys.exit(1 if unwaived or timeouts or moved or counts.get("line gone") else 0)


if __name__ == "__main__":
    main()
