#!/usr/bin/env python3
# =============================================================================
# osd_mutants.py : draw and run the one-line RTL mutants
# =============================================================================

import argparse
import csv
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time

TABLE = "dv/mutants/mutants.tsv"
KNOWN = "dv/tests/known_failures.txt"
WAIVERS = "dv/mutants/waivers.txt"
EQY = "dv/mutants/osd_mutant_eqy.py"

# Proofs start longest first, by their last measured times
PROOF_ORDER = ["M27", "M24", "M14", "M23", "M36", "M40", "M38"]
FIELDS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test"]
UNITS = ["frontend", "burst_seq", "timing", "stokes", "freq", "mimo",
         "tap_update", "carrier", "demapper", "monitor", "regfile"]

# Fixed operator list, tried in this order on a drawn line. The first that
# applies is used.
OPERATORS = [
    ("eq_to_ne", r"(?<![=!<>])==(?!=)", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("ge_to_gt", r"(?<![<>=])>=", ">"),
    ("lt_to_le", r"(?<![<])<(?![<=])", "<="),
    ("plus_to_minus", r"(?<=\s)\+(?=\s)", "-"),
    ("minus_to_plus", r"(?<=\s)-(?=\s)", "+"),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("invert_if", r"\bif \((.*)\) begin", r"if (!(\1)) begin"),
    ("shift_right_to_left", r">>>", "<<<"),
]

CONTROL_WORDS = re.compile(
    r"\b(state|valid|ready|first|last|start|done|busy|count|enable|epoch|"
    r"slot|head|tail|level|active|ctx|load|if|case)\b")
SKIP = re.compile(r"^\s*(//|logic|input|output|localparam|parameter|typedef|"
                  r"module|endmodule|import|end\b|begin\b|\)|\(|assert|"
                  r"function|endfunction|always|default)")


def added_lines(path, since):
    """Line numbers of path added or changed since the revision since."""
    out = subprocess.run(["git", "diff", "-U0", since, "--", path],
                         capture_output=True, text=True, check=True).stdout
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", out, re.M):
        first = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(first, first + count))
    return numbers


def line_map(path, since):
    """Maps each unchanged line of path at since to its line number now."""
    out = subprocess.run(["git", "diff", "-U0", since, "--", path],
                         capture_output=True, text=True, check=True).stdout
    hunks = []
    for match in re.finditer(r"^@@ -(\d+)(?:,(\d+))? \+(\d+)(?:,(\d+))? @@", out, re.M):
        old_first, new_first = int(match.group(1)), int(match.group(3))
        old_count = 1 if match.group(2) is None else int(match.group(2))
        new_count = 1 if match.group(4) is None else int(match.group(4))
        # a pure insertion names the line before it
        if old_count == 0:
            old_first += 1
        hunks.append((old_first, old_count, new_count))

    def follow(number):
        shift = 0
        for old_first, old_count, new_count in hunks:
            if old_first <= number < old_first + old_count:
                return None
            if number >= old_first + old_count:
                shift += new_count - old_count
        return number + shift
    return follow


def repoint(args):
    """Follows each row's line through the edits since a revision."""
    with open(TABLE, newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    lost = 0
    for row in rows:
        number = line_map(row["file"], args.since)(int(row["line"])) \
            if os.path.exists(row["file"]) else None
        lines = open(row["file"]).read().split("\n") if number else []
        if number is None or lines[number - 1].strip() != row["old"]:
            # The row stays. Its fault is put by hand on the line that now
            # does the job of the old one.
            print("%s: line %s of %s was rewritten, re-point the row by hand"
                  % (row["id"], row["line"], row["file"]))
            lost += 1
            continue
        if number != int(row["line"]):
            print("%s: %s line %s -> %d" % (row["id"], row["file"], row["line"], number))
            row["line"] = str(number)
    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        writer.writeheader()
        writer.writerows(rows)
    return 1 if lost else 0


def candidates(unit, since=None):
    rows = []
    folder = os.path.join("rtl", unit)
    for name in sorted(os.listdir(folder)):
        if not name.endswith(".sv"):
            continue
        path = os.path.join(folder, name)
        fresh = added_lines(path, since) if since else None
        with open(path) as handle:
            for number, text in enumerate(handle, start=1):
                if fresh is not None and number not in fresh:
                    continue
                if SKIP.match(text) or not text.strip():
                    continue
                if not any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
                    continue
                kind = "control" if CONTROL_WORDS.search(text) else "datapath"
                rows.append((path, number, kind, text.rstrip("\n")))
    return rows


def random_source(path, seed):
    # shuf reads its randomness from a file, so a fixed byte stream derived
    # from the seed string makes the draw repeatable
    if os.path.exists(path):
        return
    os.makedirs(os.path.dirname(path), exist_ok=True)
    subprocess.run("openssl enc -aes-256-ctr -nosalt -pbkdf2 -pass pass:%s "
                   "-in /dev/zero 2>/dev/null | head -c 1048576 > %s" % (seed, path),
                   shell=True, check=True)


def shuf(items, count, seed_file):
    if not items or count <= 0:
        return []
    data = "\n".join(str(i) for i in range(len(items))) + "\n"
    out = subprocess.run(
        ["shuf", "-n", str(count), "--random-source=" + seed_file],
        input=data, capture_output=True, text=True, check=True).stdout
    return [items[int(i)] for i in out.split()]


def mutate(text):
    for name, pattern, replacement in OPERATORS:
        if re.search(pattern, text):
            return name, re.sub(pattern, replacement, text, count=1)
    return None, text


def draw(args):
    if os.path.exists(TABLE) and not args.append:
        sys.exit("the table exists: rows are only added (use --append)")
    random_source(args.seed_file, args.seed)
    tests = dict(item.split("=", 1) for item in args.test)
    pool = {"control": [], "datapath": []}
    for unit in UNITS:
        for row in candidates(unit, args.since):
            pool[row[2]].append((unit,) + row)
    half = args.count // 2
    drawn = (shuf(pool["control"], half, args.seed_file)
             + shuf(pool["datapath"], args.count - half, args.seed_file))
    existing = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            existing = list(csv.DictReader(handle, delimiter="\t"))
    # ids of rows that left the table are never reused
    history = subprocess.run(["git", "log", "--format=", "-p", "--", TABLE],
                             capture_output=True, text=True, check=True).stdout
    used = [int(number) for number in re.findall(r"^[+-]M(\d+)\t", history, re.M)]
    last_id = max(used + [int(row["id"][1:]) for row in existing], default=0)
    with open(TABLE, "a", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t")
        if not existing:
            writer.writeheader()
        for index, (unit, path, number, kind, text) in enumerate(drawn):
            operator, new = mutate(text)
            writer.writerow({
                "id": "M%02d" % (last_id + index + 1), "unit": unit,
                "file": path, "line": number, "kind": kind,
                "operator": operator, "old": text.strip(), "new": new.strip(),
                "test": tests.get(unit, tests.get("default", "")),
            })


def plain_environment():
    """The environment without the make flags of the stage."""
    # A copy builds as a plain make with the tree's job counts, also when the
    # stage itself runs under make -j.
    env = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL"):
        env.pop(name, None)
    return env


def cache_environment():
    """Compiler cache settings for the sub-makes."""
    env = plain_environment()
    if shutil.which("ccache") and "OBJCACHE" not in env:
        env["OBJCACHE"] = "ccache"
    if env.get("OBJCACHE") == "ccache":
        # Every copy of the tree compiles the same generated C++ under its own
        # path, so paths are made relative and the directory is kept out of
        # the hash. The precompiled header needs the two pch sloppiness flags.
        env.setdefault("CCACHE_DIR", os.path.abspath("build/ccache"))
        env.setdefault("CCACHE_BASEDIR", os.path.abspath("."))
        env.setdefault("CCACHE_NOHASHDIR", "1")
        env.setdefault("CCACHE_SLOPPINESS",
                       "pch_defines,time_macros,include_file_mtime,include_file_ctime")
    return env


def test_items(row):
    """The row's catching tests, in the order they run."""
    return row["test"].split()


def build_keys(row):
    return {"top" if item.startswith("top:") else item for item in test_items(row)}


def row_cost(row):
    """Relative run time of a row, for ordering only."""
    return sum(10 + len(item.split(",")) if item.startswith("top:") else 1
               for item in test_items(row))


def run_item(work, item, env):
    """Builds and runs one catching test in the copy."""
    if not item.startswith("top:"):
        return subprocess.run(["make", "-C", work, "mutant-test", "MUTANT_TEST=" + item],
                              capture_output=True, text=True, env=env)
    built = subprocess.run(["make", "-C", work, "tb-p8"], capture_output=True, text=True,
                           env=env)
    if built.returncode != 0:
        return built
    names = item[len("top:"):].split(",")
    # at most four tests side by side, so two rows fit the host's cores
    jobs = min(len(names), 4)
    ran = subprocess.run(["dv/tb/run_tests.sh", "-j", str(jobs), "build/tb_p8"] + names,
                         cwd=work, capture_output=True, text=True, env=env)
    ran.stdout = built.stdout + ran.stdout
    ran.stderr = built.stderr + ran.stderr
    return ran


def run_tests(work, row, env):
    """Runs the row's tests until one fails."""
    log = ""
    for item in test_items(row):
        result = run_item(work, item, env)
        output = result.stdout + result.stderr
        log += output
        if result.returncode == 0:
            continue
        # a test name that the testbench does not know fails without testing
        if re.search(r"unknown test", output):
            return "NO-RUN", log
        ran = re.search(r"^(\d+ passed, \d+ failed|FAIL |TEST \S+ FAIL)", output, re.M)
        return ("KILLED" if ran else "NO-BUILD"), log
    return "SURVIVED", log


def run_one(row, build, env):
    work = os.path.join(build, row["id"])
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree(".", work, ignore=shutil.ignore_patterns("build", ".git"))
    os.makedirs(os.path.join(work, "build"), exist_ok=True)
    for shared in ("venv", "model"):
        os.symlink(os.path.abspath(os.path.join("build", shared)),
                   os.path.join(work, "build", shared))
    path = os.path.join(work, row["file"])
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    if number > len(lines) or lines[number - 1].strip() != row["old"]:
        # a line moved by an edit above it is found again by its text, when
        # that text stands exactly once in the file
        matches = [i + 1 for i, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return "LINE-GONE", 0.0
        number = matches[0]
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    lines[number - 1] = indent + row["new"] + "\n"
    with open(path, "w") as handle:
        handle.writelines(lines)
    start = time.time()

    # Verilator builds the testbenches with -Wno-fatal, which lets an
    # elaboration $error pass, so the mutated design is elaborated by slang
    # first, as the product build does.
    elaborated = subprocess.run(["slang", "--quiet", "--top", "osd_top", "-G", "P=8",
                                 "-f", "rtl/osd.f"], cwd=work, capture_output=True, text=True)
    if elaborated.returncode != 0:
        with open(os.path.join(build, row["id"] + ".log"), "w") as handle:
            handle.write(elaborated.stdout + elaborated.stderr)
        return "NO-BUILD", time.time() - start
    verdict, log = run_tests(work, row, env)
    with open(os.path.join(build, row["id"] + ".log"), "w") as handle:
        handle.write(log)
    if verdict != "NO-BUILD":
        shutil.rmtree(work, ignore_errors=True)
    return verdict, time.time() - start


# =============================================================================
# Equivalence proofs
# =============================================================================
PROVER = ("import sys; sys.path.insert(0, 'dv/mutants'); import osd_mutant_eqy; "
          "sys.exit(0 if osd_mutant_eqy.prove_row(sys.argv[1], int(sys.argv[2]), sys.argv[3]) "
          "else 1)")


def proof_table():
    sys.path.insert(0, os.path.dirname(EQY))
    import osd_mutant_eqy
    return osd_mutant_eqy.PROOFS


def run_proof(mutant, size, build, limit):
    """Runs one proof in its own process group, so a time-out ends all of it."""
    env = dict(plain_environment(), TMPDIR="/tmp")
    start = time.time()
    process = subprocess.Popen([sys.executable, "-c", PROVER, mutant, str(size), build],
                               stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True,
                               env=env, start_new_session=True)
    try:
        output = process.communicate(timeout=limit)[0]
        verdict = "EQUIVALENT" if process.returncode == 0 else "NOT-PROVED"
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        output = process.communicate()[0]
        verdict = "TIMEOUT"
    seconds = time.time() - start
    with open(os.path.join(build, "%s_p%d.log" % (mutant, size)), "w") as handle:
        handle.write(output)
        handle.write("%s P=%d %s %.0f s, log in %s_p%d/proof.log\n"
                     % (mutant, size, verdict, seconds, mutant, size))
    return verdict, seconds


# =============================================================================
# Stage
# =============================================================================
def listed_ids(path, prefix):
    if not os.path.exists(path):
        return set()
    with open(path) as handle:
        words = [line.split()[0] for line in handle
                 if line.strip() and not line.startswith("#")]
    return {word[len(prefix):] for word in words if word.startswith(prefix)}


def pool(count, take, work):
    threads = [threading.Thread(target=lambda: [work(item) for item in iter(take, None)])
               for _ in range(count)]
    for thread in threads:
        thread.start()
    return threads


def run(args):
    with open(TABLE, newline="") as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    ids = {i for item in args.ids for i in item.split(",") if i}
    unknown = ids - {r["id"] for r in rows}
    if unknown:
        sys.exit("no such rows: %s" % ", ".join(sorted(unknown)))
    rows = [r for r in rows if not args.units or r["unit"] in args.units]
    rows = [r for r in rows if not ids or r["id"] in ids]
    if not rows:
        sys.exit("no rows selected")
    waived = listed_ids(WAIVERS, "") | set(args.waived)
    if len(waived) > 2:
        sys.exit("more than two waived mutants")
    known = listed_ids(KNOWN, "mutant:")
    proofs = proof_table()
    os.makedirs(args.build, exist_ok=True)
    env = cache_environment()

    # Proofs start at once, beside the rows, at every size of each. A waived
    # row runs no proof.
    proof_dir = os.path.abspath(os.path.join(args.build, "proofs"))
    os.makedirs(proof_dir, exist_ok=True)
    proof_jobs = [r["id"] for r in rows if r["id"] in proofs and r["id"] not in waived]
    proof_jobs.sort(key=lambda i: PROOF_ORDER.index(i) if i in PROOF_ORDER else len(PROOF_ORDER))
    proved = {}
    proof_lock = threading.Lock()

    def take_proof():
        with proof_lock:
            return proof_jobs.pop(0) if proof_jobs else None

    def prove(mutant):
        sizes = sorted(proofs[mutant][2])
        verdicts = []
        total = 0.0
        for size in sizes:
            try:
                verdict, seconds = run_proof(mutant, size, proof_dir, args.proof_timeout)
            except OSError as error:
                print("proof %s: %s" % (mutant, error), file=sys.stderr)
                verdict, seconds = "NO-RUN", 0.0
            verdicts.append(verdict)
            total += seconds
        result = next((v for v in verdicts if v != "EQUIVALENT"), "EQUIVALENT")
        proved[mutant] = (" and ".join(str(size) for size in sizes), result, total)

    threads = pool(args.proof_jobs, take_proof, prove) if proof_jobs else []

    # The unmutated P = 8 testbench is built first, so every copy finds its
    # objects in the cache. After make test this is a no-op.
    if any("top" in build_keys(r) for r in rows):
        with open(os.path.join(args.build, "reference.log"), "w") as handle:
            subprocess.run(["make", "tb-p8"], stdout=handle, stderr=subprocess.STDOUT, env=env)

    # The first mutant of each unit testbench runs before the others of that
    # testbench, for the same reason. Rows with a proof go first, so their
    # verdicts are in when the proofs end. Otherwise the longest rows start
    # first, so no long row is left to run alone at the end of the stage.
    leaders = {}
    for row in rows:
        for key in build_keys(row) - {"top"}:
            leaders.setdefault(key, row["id"])
    pending = sorted(rows, key=lambda r: (r["id"] not in leaders.values(),
                                          r["id"] not in proofs, -row_cost(r)))
    warm = {"top"}
    outcome = {}
    turn = threading.Condition()

    def ready(row):
        return all(key in warm or leaders.get(key) == row["id"] for key in build_keys(row))

    def take_row():
        with turn:
            while pending:
                for row in pending:
                    if ready(row):
                        pending.remove(row)
                        return row
                turn.wait()
            return None

    def test(row):
        try:
            verdict = run_one(row, args.build, env)
        except (OSError, subprocess.SubprocessError) as error:
            print("mutant %s: %s" % (row["id"], error), file=sys.stderr)
            verdict = ("NO-RUN", 0.0)
        with turn:
            outcome[row["id"]] = verdict
            warm.update(build_keys(row))
            turn.notify_all()

    threads += pool(args.jobs, take_row, test)
    for thread in threads:
        thread.join()

    # Verdicts
    counts = dict.fromkeys(("killed", "proved", "waived", "listed", "failed"), 0)
    for row in rows:
        mutant = row["id"]
        verdict, seconds = outcome[mutant]
        print("MUTANT %s %s %s %s:%s %s %.0f s" % (mutant, verdict, row["unit"], row["file"],
                                                  row["line"], row["test"], seconds))
        if mutant in proved:
            size, result, proof_seconds = proved[mutant]
            print("PROOF  %s P=%s %s %.0f s" % (mutant, size, result, proof_seconds))
        if verdict == "KILLED":
            counts["killed"] += 1
            print("PASS  mutant %s: killed" % mutant)
        elif verdict != "SURVIVED":
            counts["failed"] += 1
            print("FAIL  mutant %s: %s" % (mutant, verdict))
        elif mutant in waived:
            counts["waived"] += 1
            print("KNOWN mutant %s: survivor waived in the table" % mutant)
        elif mutant in proofs:
            size, result, _ = proved[mutant]
            if result == "EQUIVALENT":
                counts["proved"] += 1
                print("PASS  mutant %s: survivor proved equivalent at P = %s" % (mutant, size))
            else:
                counts["failed"] += 1
                print("FAIL  mutant %s: survivor, proof at P = %s %s" % (mutant, size, result))
        elif mutant in known:
            counts["listed"] += 1
            print("KNOWN mutant %s: survivor listed as a known issue" % mutant)
        else:
            counts["failed"] += 1
            print("FAIL  mutant %s: survivor" % mutant)
    print("MUTANT TABLE %d rows: %d killed, %d proved, %d waived, %d listed, %d failed"
          % (len(rows), counts["killed"], counts["proved"], counts["waived"],
             counts["listed"], counts["failed"]))
    # known survivors count among the failures, as known test failures do
    print("%d passed, %d failed" % (counts["killed"] + counts["proved"],
                                    counts["waived"] + counts["listed"] + counts["failed"]))
    return 1 if counts["failed"] else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    d = sub.add_parser("draw")
    d.add_argument("--count", type=int, default=30)
    d.add_argument("--seed-file", default="build/mutants/random_source.bin")
    d.add_argument("--seed", default="ostuni-dsp-mutants")
    d.add_argument("--test", action="append", default=[],
                   help="UNIT=TEST, or default=TEST")
    d.add_argument("--append", action="store_true")
    d.add_argument("--since", help="draw only lines added since this git revision")
    m = sub.add_parser("repoint")
    m.add_argument("--since", required=True,
                   help="revision at which the table last matched the tree")
    r = sub.add_parser("run")
    r.add_argument("--build", default="build/mutants")
    r.add_argument("--units", nargs="*", default=[])
    r.add_argument("--ids", nargs="*", default=[], help="rows, space or comma separated")
    r.add_argument("--waived", nargs="*", default=[])
    r.add_argument("--jobs", type=int, default=2)
    r.add_argument("--proof-jobs", type=int, default=2)
    r.add_argument("--proof-timeout", type=int, default=3600, help="seconds per proof")
    args = parser.parse_args()
    if args.command == "draw":
        draw(args)
        return 0
    if args.command == "repoint":
        return repoint(args)
    return run(args)


if __name__ == "__main__":
    sys.exit(main())
