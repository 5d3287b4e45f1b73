#!/usr/bin/env python3
"""Draw and run the planted RTL faults of the mutant table."""

import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import signal
import threading
import subprocess
import sys
import time

TABLE = "dv/mutants/mutants.tsv"
PROOFS = "formal/mutants/proofs.tsv"
WALL_LIMIT_SECONDS = 900
SEED_TEXT = "murrelet-mutants"
FIELDS = ["id", "unit", "kind", "file", "line", "old", "new", "test"]

# Share of the 30 faults per unit of the baseband, then the time-transfer core's units, and the
# bench that runs each unit's faults
SHARES = {"corr": 6, "loop": 5, "acq": 5, "fft": 3, "fe": 3, "time": 3, "csr": 3, "ffe": 2,
          "tts_dmtd": 2, "tts_tod": 2, "tts_stamp": 2, "tts_servo": 2, "tts_csr": 2}
BENCH = {"corr": "corr", "loop": "loop", "acq": "acq", "fft": "fft",
         "fe": "top", "time": "top", "csr": "top", "ffe": "ffe",
         "tts_dmtd": "tts_dmtd", "tts_tod": "tts_tod", "tts_stamp": "tts_stamp",
         "tts_servo": "tts_servo", "tts_csr": "tts_tod"}

# Make variable that picks a bench's tests
TEST_LIST = {"top": "TOP_TESTS", "e2e": "E2E_TESTS", "acq": "ACQ_TESTS", "ffe": "FFE_TESTS",
             "loop": "LOOP_TESTS", "tts": "TTS_TESTS", "tts_dmtd": "TTS_DMTD_TESTS",
             "tts_tod": "TTS_TOD_TESTS", "tts_stamp": "STAMP_TESTS", "tts_servo": "TTS_SERVO_TESTS"}

# Rough seconds of a bench's longest row on two cores, to start the longest rows first
ROW_SECONDS = {"e2e": 260, "loop": 180, "ffe": 150, "acq": 140, "corr": 120, "fft": 70, "top": 40,
               "tts": 40, "tts_stamp": 20, "tts_dmtd": 15, "tts_servo": 15, "tts_tod": 10}

# Make variables that every row of a bench runs with
# Give the acquisition rows a search limit of 17,000,000 cycles instead of the bench's 40,000,000,
# because a fault that stops the search is killed only by that watchdog. The longest wait for o_done
# in make test-acq is 12,968,424 cycles, so the limit leaves a margin of 31%.
ROW_VARIABLES = {"acq": ["ACQ_SEARCH_LIMIT=17000000"]}

# Operators in a fixed order: old text, new text
OPERATORS = [
    (" == ", " != "), (" != ", " == "), (" && ", " || "), (" || ", " && "),
    (" + ", " - "), (" - ", " + "), ("1'b1", "1'b0"), ("1'b0", "1'b1"),
    (" >= ", " > "), (" > ", " >= "), (" & ", " | "), (" | ", " & "),
    (" ^ ", " & "), ("'1", "'0"), ("'0", "'1"),
]
CONTROL_WORDS = re.compile(
    r"\b(if|case|else)\b|state|valid|ready|busy|pending|enable|_en\b|start|done|mode|"
    r"count|full|empty|lock|tag|slot|owner|grant")


def candidate_lines(unit):
    """List (file, line number, text) of body lines that take an operator."""
    # The time-transfer core keeps its units in one folder, named by prefix
    if unit.startswith("tts_"):
        folder = os.path.join("rtl", "tts")
        prefix = "mrl_" + unit
    else:
        folder = os.path.join("rtl", unit)
        prefix = ""
    found = []
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv") or name.endswith("_pkg.sv") or not name.startswith(prefix):
            continue
        path = os.path.join(folder, name)
        skip_depth = 0
        with open(path) as handle:
            for number, text in enumerate(handle, 1):
                stripped = text.strip()
                if stripped.startswith("`ifdef FORMAL") or stripped.startswith("`ifndef SYNTHESIS"):
                    skip_depth += 1
                elif stripped.startswith("`endif") and skip_depth:
                    skip_depth -= 1
                if skip_depth or not stripped or stripped.startswith("//"):
                    continue
                if re.search(r"\b(assert|assume|cover|property|localparam|parameter|input|output)\b",
                             stripped) or "$" in stripped:
                    continue
                code = stripped.split("//")[0]
                if any(old in code for old, _ in OPERATORS):
                    found.append((path, number, text.rstrip("\n")))
    return found


def shuffled(items):
    """Order items with shuf and a fixed random source so the draw can be repeated."""
    source = os.path.abspath("build/mutants/random_source")
    os.makedirs(os.path.dirname(source), exist_ok=True)
    with open(source, "w") as handle:
        handle.write(SEED_TEXT * 4096)
    keys = "\n".join(str(index) for index in range(len(items))) + "\n"
    result = subprocess.run(["shuf", "--random-source=" + source], input=keys,
                            capture_output=True, text=True, check=True)
    return [items[int(key)] for key in result.stdout.split()]


def read_notes():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        return [line.rstrip("\n") for line in handle if line.startswith("# Rows")]


def read_table():
    if not os.path.exists(TABLE):
        return []
    with open(TABLE) as handle:
        rows = [line for line in handle if not line.startswith("#")]
    return list(csv.DictReader(rows, delimiter="\t"))


def write_table(rows, notes=None):
    notes = read_notes() if notes is None else notes
    os.makedirs(os.path.dirname(TABLE), exist_ok=True)
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs. Each row is a one-line fault that scripts/mutants.py applies\n")
        handle.write("# to a copy of the repository and runs against the named test; none is ever in the product.\n")
        for note in notes:
            handle.write(note + "\n")
        writer = csv.DictWriter(handle, FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)


def draw(unit, count=0, kind=None):
    """Draw a unit's share, or with count a top-up of rows whose lines are gone."""
    rows = read_table()
    drawn = any(row["unit"] == unit for row in rows)
    if drawn and not count:
        sys.exit(f"mutants: {unit} already drawn; later draws only add rows (use --count)")
    used = {(row["file"], squeeze(row["old"])) for row in rows}
    lines = [item for item in candidate_lines(unit) if (item[0], squeeze(item[2])) not in used]
    control = [item for item in lines if CONTROL_WORDS.search(item[2])]
    data = [item for item in lines if not CONTROL_WORDS.search(item[2])]
    if count:
        pool = control if kind == "control" else data
        picked = [(kind, item) for item in shuffled(pool)[:count]]
    else:
        share = SHARES[unit]
        want_control = (share + 1) // 2
        picked = [("control", item) for item in shuffled(control)[:want_control]]
        picked += [("data", item) for item in shuffled(data)[:share - len(picked)]]
        if len(picked) < share:
            picked += [("control", item) for item in shuffled(control)[want_control:][:share - len(picked)]]
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    for kind_name, (path, number, text) in picked:
        code = text.split("//")[0]
        applicable = [pair for pair in OPERATORS if pair[0] in code]
        old, new = applicable[number % len(applicable)]
        code_start = len(text) - len(text.lstrip())
        mutated = text[:code_start] + code.strip().replace(old, new, 1) + text[code_start + len(code.strip()):]
        rows.append({"id": next_id, "unit": unit, "kind": kind_name, "file": path, "line": number,
                     "old": text.strip(), "new": mutated.strip(), "test": f"{BENCH[unit]}.*"})
        print(f"mutants: drew {next_id} {kind_name} {path}:{number}: '{old}' -> '{new}'")
        next_id += 1
    write_table(rows)


def drop(ids, reason):
    """Remove rows whose lines are gone, keeping the reason in the table's notes."""
    rows = read_table()
    kept = [row for row in rows if row["id"] not in ids]
    notes = read_notes() + [f"# Rows {', '.join(ids)} left the table: {reason}"]
    write_table(kept, notes)


def check():
    """Check that every row names the file and line that hold its old text, as run applies it."""
    rows = read_table()
    if not rows:
        sys.exit("mutants: FAILED, the table has no rows")
    stale = 0
    for row in rows:
        recorded = (row["file"], int(row["line"]))
        lines = []
        if os.path.exists(row["file"]):
            with open(row["file"]) as handle:
                lines = handle.readlines()
        if recorded[1] <= len(lines) and squeeze(lines[recorded[1] - 1]) == squeeze(row["old"]):
            print(f"mutants: row {row['id']} at {row['file']}:{row['line']}")
            continue
        stale += 1

        # Find the line that run would change, with the same search as apply_fault
        folder = os.path.dirname(row["file"])
        candidates = [row["file"]] + sorted(
            os.path.join(folder, name) for name in os.listdir(folder)
            if name.endswith(".sv") and os.path.join(folder, name) != row["file"])
        place = ""
        for path in candidates:
            if not os.path.exists(path):
                continue
            with open(path) as handle:
                matches = [index for index, text in enumerate(handle, 1)
                           if squeeze(text) == squeeze(row["old"])]
            if matches:
                target = recorded[1] if path == row["file"] else 1
                place = f"{path}:{min(matches, key=lambda index: abs(index - target))}"
                if len(matches) > 1:
                    place += f" (nearest of lines {', '.join(str(index) for index in matches)})"
                break
        if place:
            print(f"FAIL mutants.row_{row['id']}: {row['file']}:{row['line']} no longer holds the "
                  f"old text, run would change {place}")
        else:
            print(f"FAIL mutants.row_{row['id']}: the old text is gone from {folder}")
    print(f"mutants: {len(rows) - stale} of {len(rows)} rows at their recorded line")
    return 1 if stale else 0


def known_failures():
    """Checks named in the first column of a known-issues table row; they never count as a kill."""
    try:
        with open("doc/known_issues.rst") as handle:
            return set(re.findall(r"^\s*\* - ``([a-z0-9_]+\.[a-z0-9_.]+)``\s*$", handle.read(), re.M))
    except OSError:
        return set()


def read_proofs():
    try:
        with open(PROOFS) as handle:
            lines = [line for line in handle if not line.startswith("#")]
    except OSError:
        return {}
    return {proof["id"]: proof for proof in csv.DictReader(lines, delimiter="\t")}


def judged_by_proof(row):
    """Tell whether the proof table takes the row's verdict from its proof alone, without a run."""
    proof = read_proofs().get(row["id"])
    if proof is None:
        return False
    simulate = (proof.get("simulate") or "").strip()
    if simulate not in ("yes", "no"):
        sys.exit(f"mutants: FAILED, the simulate column of row {row['id']} in {PROOFS} is '{simulate}'")
    return simulate == "no"


def equivalence_proof(row, formal):
    """Name the passing equivalence proof of a surviving row, or say why it does not count."""
    proofs = read_proofs()
    if row["id"] not in proofs:
        return "", ""
    name = f"formal.mutant_{row['id']}"
    status = os.path.join(formal, f"mutant_{row['id']}", "status")
    if not os.path.exists(status):
        return "", f"{name} has no result in {formal} (run make formal first)"
    with open(status) as handle:
        result = handle.read().split()
    if not result or result[0] != "PASS":
        return "", f"{name} did not pass ({' '.join(result) or 'empty status'})"

    # Count only a proof that ran after the last change of its inputs
    inputs = [TABLE, PROOFS, row["file"], os.path.join(os.path.dirname(PROOFS), "miter.py")]
    if proofs[row["id"]].get("rules", "-") != "-":
        inputs.append(os.path.join(os.path.dirname(PROOFS), proofs[row["id"]]["rules"]))
    if any(os.path.exists(path) and os.path.getmtime(path) > os.path.getmtime(status) for path in inputs):
        return "", f"{name} is older than one of its inputs (run make formal again)"
    return name, ""


def squeeze(text):
    return " ".join(text.split())


def apply_fault(copy, row):
    """Replace the drawn line, found by its text nearest to its recorded place in the unit's files."""
    recorded_path = os.path.join(copy, row["file"])
    folder = os.path.dirname(recorded_path)
    candidates = [recorded_path] + sorted(
        os.path.join(folder, name) for name in os.listdir(folder)
        if name.endswith(".sv") and os.path.join(folder, name) != recorded_path)
    for path in candidates:
        if not os.path.exists(path):
            continue
        with open(path) as handle:
            lines = handle.readlines()
        matches = [index for index, text in enumerate(lines) if squeeze(text) == squeeze(row["old"])]
        if not matches:
            continue
        recorded = int(row["line"]) - 1 if path == recorded_path else 0
        number = min(matches, key=lambda index: abs(index - recorded))
        indent = lines[number][:len(lines[number]) - len(lines[number].lstrip())]
        lines[number] = indent + row["new"] + "\n"
        with open(path, "w") as handle:
            handle.writelines(lines)
        return True
    return False


def narrowed_tests(test):
    """Make variables that limit a bench to the one test a row names, if it names one."""
    bench, _, name = test.partition(".")
    if bench not in TEST_LIST or not name or "*" in name:
        return []
    return [f"{TEST_LIST[bench]}={name}"]


def run_one(build, tracked, row, build_jobs):
    """Apply one fault to a fresh copy and run its bench; return killed, survived or error."""
    lines = []
    copy = os.path.join(build, "m" + row["id"])
    shutil.rmtree(copy, ignore_errors=True)
    for path in tracked:
        if not os.path.isfile(path):
            continue
        os.makedirs(os.path.dirname(os.path.join(copy, path)) or copy, exist_ok=True)
        shutil.copy2(path, os.path.join(copy, path))
    if not apply_fault(copy, row):
        return "error", [f"mutant {row['id']}: ERROR, the drawn line of {row['file']} is gone"]
    bench = row["test"].split(".", 1)[0]
    lines.append(f"mutant {row['id']}: {row['file']}:{row['line']} '{row['new']}', ran test-{bench}")
    command = ["make", "--no-print-directory", f"test-{bench}", f"BUILD_JOBS={build_jobs}"]
    command += narrowed_tests(row["test"]) + ROW_VARIABLES.get(bench, [])
    lines[-1] += f" {' '.join(command[3:])}"
    environment = dict(os.environ)
    if shutil.which("ccache"):
        environment["OBJCACHE"] = "ccache"
        environment.setdefault("CCACHE_DIR", os.path.join(os.getcwd(), "build", "ccache"))
        environment.setdefault("CCACHE_BASEDIR", os.getcwd())
    pattern = re.compile("^" + re.escape(row["test"]).replace(r"\*", ".*") + "$")
    known = known_failures()
    process = subprocess.Popen(command, cwd=copy,
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               env=environment, start_new_session=True)
    timer = threading.Timer(WALL_LIMIT_SECONDS, os.killpg, (process.pid, signal.SIGKILL))
    timer.start()
    collected = []
    stopped_early = False
    for text in process.stdout:
        collected.append(text)
        found = re.match(r"^FAIL (\S+?):?(?:\s|$)", text)
        # Stop the bench at the first failure of the named test, which is the kill
        name = found.group(1) if found else ""
        if found and pattern.match(name) and name not in known and not name.endswith(".build"):
            stopped_early = True
            os.killpg(process.pid, signal.SIGKILL)
            break
    process.wait()
    timer.cancel()
    output = "".join(collected)
    if not stopped_early and process.returncode == -signal.SIGKILL:
        with open(os.path.join(build, f"m{row['id']}.log"), "w") as handle:
            handle.write(output)
        shutil.rmtree(copy, ignore_errors=True)
        lines.append(f"mutant {row['id']}: ERROR, no result after {WALL_LIMIT_SECONDS} s "
                     f"(a wall-clock time-out is no kill)")
        return "error", lines
    with open(os.path.join(build, f"m{row['id']}.log"), "w") as handle:
        handle.write(output)
    results = re.findall(r"^(PASS|FAIL) (\S+?):?(?:\s|$)", output, re.M)
    shutil.rmtree(copy, ignore_errors=True)
    built = not any(name.endswith(".build") for word, name in results if word == "FAIL")
    assertion = re.search(r"^(?:\[\d+\] )?%Error: (\S+): Assertion failed", output, re.M)
    if built and assertion:
        lines.append(f"mutant {row['id']}: killed by an RTL assertion at {assertion.group(1)} in {bench}")
        return "killed", lines
    if not results or not built:
        lines.append(f"mutant {row['id']}: ERROR, the bench did not build or run (a build error is no kill)")
        return "error", lines
    killed = [name for word, name in results
              if word == "FAIL" and pattern.match(name) and name not in known]
    if killed:
        lines.append(f"mutant {row['id']}: killed by {killed[0]}")
        return "killed", lines
    lines.append(f"mutant {row['id']}: SURVIVED")
    return "survived", lines


def run(build, units, only, jobs, formal):
    rows = [row for row in read_table() if row["unit"] in units]
    if only:
        rows = [row for row in rows if row["id"] in only]
    if not rows:
        sys.exit("mutants: FAILED, no rows to run")

    # Leave out the rows whose verdict is their equivalence proof
    proof_only = [row for row in rows if judged_by_proof(row)]
    rows = [row for row in rows if not judged_by_proof(row)]
    for row in proof_only:
        print(f"mutant {row['id']}: not simulated, judged by formal.mutant_{row['id']} "
              f"({row['test']} exercises its line)", flush=True)
    os.makedirs(build, exist_ok=True)
    tracked = subprocess.run(["git", "ls-files"], capture_output=True, text=True, check=True).stdout.split()

    # Start the longest rows first
    rows.sort(key=lambda row: -ROW_SECONDS.get(row["test"].split(".", 1)[0], 0))

    # Share the cores between rows
    cores = len(os.sched_getaffinity(0))
    jobs = jobs or min(cores, 4)
    build_jobs = max(1, cores // jobs)
    print(f"mutants: running {len(rows)} faults of {' '.join(units)}, {jobs} at a time "
          f"with {build_jobs} build jobs each", flush=True)
    def timed(row):
        start = time.monotonic()
        outcome, lines = run_one(build, tracked, row, build_jobs)
        lines[-1] += f" ({time.monotonic() - start:.0f} s)"
        return outcome, lines

    outcomes = {row["id"]: "survived" for row in proof_only}
    started = time.monotonic()
    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        futures = {pool.submit(timed, row): row["id"] for row in rows}
        for future in concurrent.futures.as_completed(futures):
            try:
                outcome, lines = future.result()
            except Exception as error:
                outcome, lines = "error", [f"mutant {futures[future]}: ERROR, the run stopped: {error}"]
            outcomes[futures[future]] = outcome
            print("\n".join(lines), flush=True)
    killed = sum(outcome == "killed" for outcome in outcomes.values())
    survived = sorted((key for key, value in outcomes.items() if value == "survived"), key=int)
    errors = sorted((key for key, value in outcomes.items() if value == "error"), key=int)
    print(f"mutants: {killed} killed, {len(survived)} survived {survived}, "
          f"{len(errors)} did not run {errors}, of {len(rows) + len(proof_only)} "
          f"({len(proof_only)} not simulated) in {time.monotonic() - started:.0f} s")

    # Accept a survivor whose equivalence proof passed in make formal
    by_id = {row["id"]: row for row in rows + proof_only}
    proven = []
    unsimulated = {row["id"] for row in proof_only}
    for key in survived:
        proof, note = equivalence_proof(by_id[key], formal)
        verdict = "not simulated" if key in unsimulated else "SURVIVED"
        if proof:
            proven.append(key)
            print(f"mutant {key}: {verdict}, proven equivalent by {proof}")
        else:
            print(f"mutant {key}: {verdict}, not proven: {note or 'no proof in ' + PROOFS}")
    known = known_failures()
    open_rows = [key for key in survived + errors if key not in proven and f"mutants.{key}" not in known]
    for key in survived + errors:
        if key not in open_rows and key not in proven:
            print(f"mutant {key}: listed in the known issues")
    print(f"mutants: {len(proven)} proven equivalent {proven}")
    print(f"{killed + len(proven)} passed, {len(open_rows)} failed")
    return 0 if not open_rows else 1


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    drawing = sub.add_parser("draw")
    drawing.add_argument("--unit", required=True, choices=sorted(SHARES))
    drawing.add_argument("--count", type=int, default=0)
    drawing.add_argument("--kind", choices=["control", "data"], default="control")
    dropping = sub.add_parser("drop")
    dropping.add_argument("--ids", nargs="+", required=True)
    dropping.add_argument("--reason", required=True)
    sub.add_parser("check", help="check that every row names the line that holds its old text")
    running = sub.add_parser("run")
    running.add_argument("--build", default="build/mutants")
    running.add_argument("--units", default=os.environ.get("MUTANT_UNITS", ""))
    running.add_argument("--only", nargs="*", default=[])
    running.add_argument("--jobs", type=int, default=0)
    running.add_argument("--formal", default="",
                         help="results of make formal, by default formal beside the build folder")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args.unit, args.count, args.kind)
        return 0
    if args.command == "drop":
        drop(args.ids, args.reason)
        return 0
    if args.command == "check":
        return check()
    units = args.units.split()
    if not units:
        sys.exit("mutants: FAILED, no unit is enabled (MUTANT_UNITS)")
    build = os.path.abspath(args.build)
    formal = os.path.abspath(args.formal or os.path.join(os.path.dirname(build), "formal"))
    return run(build, units, args.only, args.jobs, formal)


if __name__ == "__main__":
    sys.exit(main())
