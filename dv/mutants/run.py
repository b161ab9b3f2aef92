#!/usr/bin/env python3
# Mutant runner

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status", "note"]
OPERATORS = {"relational", "logical", "bitwise", "arithmetic", "constant", "invert", "flip", "drop"}
MAX_WAIVED = 2
LOG_KEEP = 4 << 20
MAKE_ENVIRONMENT = ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES", "GNUMAKEFLAGS")

print_lock = threading.Lock()


def say(text):
    with print_lock:
        print(text, flush=True)


def unescape(text):
    return re.sub(r"\\(.)", lambda match: "\t" if match.group(1) == "t" else match.group(1), text)


def read_table(path):
    rows = []
    problems = []
    with open(path) as table:
        header = table.readline().rstrip("\n").split("\t")
        if header != COLUMNS:
            return [], [f"header is not: {' '.join(COLUMNS)}"]
        for number, line in enumerate(table, start=2):
            if not line.strip():
                continue
            fields = line.rstrip("\n").split("\t")
            if len(fields) != len(COLUMNS):
                problems.append(f"line {number}: {len(fields)} fields, expected {len(COLUMNS)}")
                continue
            row = dict(zip(COLUMNS, fields))
            row["old"] = unescape(row["old"])
            row["new"] = unescape(row["new"])
            if not row["line"].isdigit():
                problems.append(f"line {number}: line number {row['line']!r}")
            elif row["kind"] not in ("control", "data"):
                problems.append(f"line {number}: kind {row['kind']!r}")
            elif row["status"] not in ("joined", "pending"):
                problems.append(f"line {number}: status {row['status']!r}")
            elif row["operator"] not in OPERATORS:
                problems.append(f"line {number}: operator {row['operator']!r}")
            elif row["old"].strip() == row["new"].strip():
                problems.append(f"line {number}: new text equals old text")
            elif any(row["id"] == other["id"] for other in rows):
                problems.append(f"line {number}: id {row['id']} appears twice")
            else:
                rows.append(row)
    return rows, problems


def waiver(row):
    match = re.search(r"\b(waived|equivalent):\s*(\S.*)", row["note"])
    return (match.group(1), match.group(2)) if match else (None, None)


def project_files():
    try:
        listing = subprocess.run(
            ["git", "-C", str(ROOT), "ls-files", "-z", "--cached", "--others", "--exclude-standard"],
            capture_output=True, check=True,
        ).stdout.decode().split("\0")
    except (OSError, subprocess.CalledProcessError):
        listing = [path.relative_to(ROOT).as_posix() for path in ROOT.rglob("*") if path.is_file()]
    files = []
    for name in listing:
        parts = name.split("/")
        if not name or parts[0] in ("build", ".git") or "__pycache__" in parts:
            continue
        if (ROOT / name).is_file():
            files.append(name)
    return sorted(set(files))


def snapshot(destination):
    if destination.exists():
        shutil.rmtree(destination)
    files = project_files()
    for name in files:
        target = destination / name
        target.parent.mkdir(parents=True, exist_ok=True)
        shutil.copy2(ROOT / name, target, follow_symlinks=False)
    return len(files)


def clone(base, destination):
    if destination.exists():
        shutil.rmtree(destination)
    shutil.copytree(base, destination, symlinks=True)


def trim_logs(copy):
    """Keep the head and tail of every large log, to save disk space."""
    for path in (copy / "build").rglob("*.log"):
        size = path.stat().st_size
        if size <= 2 * LOG_KEEP:
            continue
        with open(path, "rb") as stream:
            head = stream.read(LOG_KEEP)
            stream.seek(size - LOG_KEEP)
            tail = stream.read()
        with open(path, "wb") as stream:
            stream.write(head + f"\n[{size - 2 * LOG_KEEP} bytes left out]\n".encode() + tail)


class Make:
    def __init__(self, extra, file_limit):
        self.extra = extra
        self.file_limit = file_limit
        self.environment = {key: value for key, value in os.environ.items() if key not in MAKE_ENVIRONMENT}

    def run(self, copy, target, limit, log):
        # Cap the size of every file written, because a broken design can fill a
        # log with gigabytes of assertion failures before its time is up
        command = ["bash", "-c", 'ulimit -f "$0" && exec "$@"', str(self.file_limit // 1024)]
        command += ["make", "-C", str(copy), "-f", "Makefile"]
        if "dv/mutants/mutants.mk" not in (copy / "Makefile").read_text():
            command += ["-f", "dv/mutants/mutants.mk"]
        command += [target, f"TB_TIMEOUT={limit}", "JOBS=1"] + self.extra
        with open(log, "a") as stream:
            stream.write(" ".join(command) + "\n")
            stream.flush()
            try:
                subprocess.run(command, env=self.environment, stdout=stream, stderr=subprocess.STDOUT,
                               timeout=2 * limit + 120)
            except subprocess.TimeoutExpired:
                stream.write("make did not return\n")


def read_result(copy, kind, test):
    path = copy / "build" / kind / test / "result"
    return path.read_text().strip() if path.is_file() else None


def clear_result(copy, kind, test):
    (copy / "build" / kind / test / "result").unlink(missing_ok=True)


def locate(lines, number, old):
    """Index of the line holding old, nearest the recorded number, or None."""
    if 0 < number <= len(lines) and lines[number - 1].strip() == old:
        return number - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == old]
    if not matches:
        return None
    return min(matches, key=lambda index: abs(index + 1 - number))


class Runner:
    def __init__(self, args, rows):
        self.args = args
        self.rows = rows
        self.work = Path(args.work) if Path(args.work).is_absolute() else ROOT / args.work
        self.base = self.work / "base"
        self.make = Make(args.make_variables, args.log_limit << 20)
        self.baseline = {}

    def limit(self, test):
        if self.args.timeout:
            return self.args.timeout
        seconds = self.baseline[test][1]
        return int(max(self.args.min_timeout, self.args.factor * seconds))

    def run_baseline(self, pool):
        copy = self.work / "baseline"
        clone(self.base, copy)
        log = copy / "mutant.log"
        tests = sorted({test for row in self.rows for test in row["tests"]})
        say(f"mutants: baseline of {len(tests)} testbenches")

        def one(test):
            clear_result(copy, "sim", test)
            self.make.run(copy, f"run/sim/{test}", self.args.baseline_timeout, log)
            verdict = read_result(copy, "sim", test) or "FAIL no result"
            passed = verdict.startswith("PASS")
            seconds = float(verdict.split()[1]) if passed else 0.0
            self.baseline[test] = (passed, seconds, verdict)
            say(f"  baseline {test}: {'PASS' if passed else verdict} ({seconds:.1f} s)")

        list(pool.map(one, tests))

    def run_mutant(self, row):
        if not row["tests"]:
            return "no test", "no testbench named"
        for test in row["tests"]:
            passed, _, verdict = self.baseline[test]
            if not passed:
                return "baseline fails", f"{test} fails without the mutant: {verdict}"

        # Find the line
        source = self.base / row["file"]
        if not source.is_file():
            return "line gone", "file gone"
        lines = source.read_text().split("\n")
        index = locate(lines, int(row["line"]), row["old"].strip())
        if index is None:
            return "line gone", "old text not found"
        moved = "" if index + 1 == int(row["line"]) else f", now line {index + 1}"

        # Apply to a copy
        copy = self.work / row["id"]
        clone(self.base, copy)
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"].strip()
        (copy / row["file"]).write_text("\n".join(lines))
        log = copy / "mutant.log"

        timed_out = []
        for test in row["tests"]:
            limit = self.limit(test)
            clear_result(copy, "sim", test)
            self.make.run(copy, f"run/sim/{test}", limit, log)
            verdict = read_result(copy, "sim", test) or "FAIL no result"
            if verdict.startswith("PASS"):
                continue
            if "timed out" in verdict:
                timed_out.append(f"{test} over {limit} s")
                continue
            if verdict == f"FAIL exit {128 + signal.SIGXFSZ}":
                return "log limit", f"{test} wrote a file over {self.args.log_limit} MiB{moved}"

            # Tell a failed test from a failed build
            clear_result(copy, "sim-elab", test)
            self.make.run(copy, f"mutant-elab/{test}", limit, log)
            built = read_result(copy, "sim-elab", test)
            if built is None:
                return "error", f"the build check of {test} did not run{moved}, see {log}"
            if not built.startswith("PASS"):
                return "no build", f"{test}: {built[5:]}{moved}"
            return "killed", f"{test}: {verdict[5:]}{moved}"
        if timed_out:
            return "time-out", ", ".join(timed_out) + moved
        return "survived", ", ".join(row["tests"]) + " passes" + moved

    def run(self):
        self.work.mkdir(parents=True, exist_ok=True)
        count = snapshot(self.base)
        say(f"mutants: snapshot of {count} files in {self.base}")
        results = {}
        with ThreadPoolExecutor(max_workers=self.args.jobs) as pool:
            self.run_baseline(pool)
            say(f"mutants: {len(self.rows)} mutants, {self.args.jobs} jobs")

            def one(row):
                start = time.time()
                try:
                    verdict, detail = self.run_mutant(row)
                except Exception as error:  # report and count it, never drop a row
                    verdict, detail = "error", f"{type(error).__name__}: {error}"
                kind, reason = waiver(row)
                if verdict == "survived" and kind:
                    verdict, detail = kind, f"{detail}, {kind}: {reason}"
                if (self.work / row["id"] / "build").is_dir():
                    trim_logs(self.work / row["id"])
                results[row["id"]] = (verdict, detail)
                say(f"  {row['id']:4} {verdict:14} {row['status']:7} {row['test']:12} "
                    f"{row['file']}:{row['line']} {row['operator']} ({detail}, {time.time() - start:.1f} s)")

            list(pool.map(one, self.rows))
        return results


def main():
    parser = argparse.ArgumentParser(description="Run every mutant of the table against its testbench.")
    parser.add_argument("--table", default="dv/mutants/table.tsv")
    parser.add_argument("--work", default="build/mutants", help="folder for the copies")
    parser.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    parser.add_argument("--only", default="", help="comma-separated mutant ids")
    parser.add_argument("--timeout", type=int, default=0, help="fixed limit in seconds for each test run")
    parser.add_argument("--factor", type=float, default=10.0, help="limit as a multiple of the baseline time")
    parser.add_argument("--min-timeout", type=int, default=120, help="smallest limit in seconds")
    parser.add_argument("--baseline-timeout", type=int, default=900)
    parser.add_argument("--log-limit", type=int, default=256, help="largest file a run may write, in MiB")
    parser.add_argument("make_variables", nargs="*", metavar="NAME=VALUE", help="passed to every make call")
    args = parser.parse_args()
    args.jobs = max(1, args.jobs)

    table = Path(args.table) if Path(args.table).is_absolute() else ROOT / args.table
    if not table.is_file():
        print(f"mutants: no table {table}")
        print("mutants: FAIL")
        return 1
    rows, problems = read_table(table)
    for problem in problems:
        print(f"mutants: {table}: {problem}")
    if problems or not rows:
        print("mutants: FAIL, the table cannot be read" if problems else "mutants: FAIL, the table is empty")
        return 1
    waived = sum(1 for row in rows if waiver(row)[0] == "waived")
    if args.only:
        wanted = set(args.only.split(","))
        rows = [row for row in rows if row["id"] in wanted]
    for row in rows:
        row["tests"] = [test for test in row["test"].split(",") if test and test != "-"]

    results = Runner(args, rows).run()

    # Count
    counts = {}
    failures = []
    pending = 0
    for row in rows:
        verdict, detail = results[row["id"]]
        counts[verdict] = counts.get(verdict, 0) + 1
        if row["status"] != "joined":
            pending += 1
        elif verdict not in ("killed", "waived", "equivalent"):
            failures.append(f"  {row['id']} {verdict}: {detail}")

    if failures:
        print("mutants: joined rows that fail the run")
        for line in failures:
            print(line)
    if waived > MAX_WAIVED:
        print(f"mutants: {waived} rows of the table are waived, at most {MAX_WAIVED} are allowed")
    others = ", ".join(f"{counts[name]} {name}" for name in sorted(counts)
                       if name not in ("killed", "survived", "no build", "time-out"))
    print(f"mutants: {pending} pending rows not counted" + (f", {others}" if others else ""))
    print(f"mutants: {counts.get('killed', 0)} killed, {counts.get('survived', 0)} survived, "
          f"{counts.get('no build', 0)} no build, {counts.get('time-out', 0)} time-out")
    return 1 if failures or waived > MAX_WAIVED else 0


if __name__ == "__main__":
    sys.exit(main())
