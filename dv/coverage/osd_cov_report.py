#!/usr/bin/env python3
# =============================================================================
# osd_cov_report.py : coverage figures and cover-point hits
# =============================================================================
"""Reads a merged Verilator coverage database and judges it.

Lines and branches count the points of files under rtl/ after the
exclusions. Cover points are the user points of dv/coverage. Every result
is printed as PASS, FAIL or KNOWN, as the test runners do, and the run ends
with 'N passed, M failed'.
"""

import argparse
import collections
import os
import re
import sys

RTL = "rtl/"
COVER = "dv/coverage/"
KNOWN = "dv/tests/known_failures.txt"


# -----------------------------------------------------------------------------
# Database
# -----------------------------------------------------------------------------
def read_points(path):
    """Yields (fields, count) of every point in a coverage database."""
    with open(path, encoding="utf-8", errors="replace") as handle:
        for text in handle:
            match = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not match:
                if text.startswith("C "):
                    raise ValueError("unparsed database line: " + text[:80])
                continue
            fields = {}
            for item in match.group(1).split("\x01"):
                if "\x02" in item:
                    key, value = item.split("\x02", 1)
                    fields[key] = value
            yield fields, int(match.group(2))


def source_lines(fields):
    """Source lines a point stands for, from its S field or its own line."""
    spans = fields.get("S")
    if not spans:
        return [int(fields["l"])]
    lines = []
    for span in spans.split(","):
        first, _, last = span.partition("-")
        lines.extend(range(int(first), int(last or first) + 1))
    return lines


# -----------------------------------------------------------------------------
# Exclusions
# -----------------------------------------------------------------------------
def read_exclusions(path):
    """Rows of 'file:first[-last] | kind | text | reason', and rules.

    The kind is line, branch, branch:ARM (one arm, as Verilator names it) or
    all.
    """
    rows = []
    with open(path) as handle:
        for number, text in enumerate(handle, start=1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            parts = [part.strip() for part in text.split(" | ")]
            if len(parts) != 4 or not re.match(r"^(line|all|branch(:\w+)?)$", parts[1]) or not parts[3]:
                raise ValueError("%s:%d: expected 'file:lines | kind | text | reason'" % (path, number))
            place, kind, fragment, reason = parts
            if place.startswith("rule:"):
                rows.append({"rule": place[5:], "kind": kind, "text": fragment,
                             "reason": reason, "row": number})
                continue
            name, _, span = place.rpartition(":")
            first, _, last = span.partition("-")
            rows.append({"file": name, "first": int(first), "last": int(last or first),
                         "kind": kind, "text": fragment, "reason": reason, "row": number})
    return rows


def check_exclusion(row):
    """A row whose text is not on its first line no longer applies."""
    if "rule" in row:
        return None if row["rule"] in RULES else "unknown rule " + row["rule"]
    try:
        with open(row["file"]) as handle:
            lines = handle.read().split("\n")
    except OSError:
        return "file not found"
    if row["first"] > len(lines) or row["text"] not in lines[row["first"] - 1]:
        return "text '%s' not on line %d" % (row["text"], row["first"])
    return None


def excluded(rows, name, line, kind, arm=None):
    """A kind of 'branch:arm' excludes one arm of the branches on its lines."""
    kinds = (kind, "all", "%s:%s" % (kind, arm))
    return any("file" in r and r["file"] == name and r["first"] <= line <= r["last"]
               and r["kind"] in kinds for r in rows)


class Sources:
    """Source lines of the RTL, read once."""

    def __init__(self):
        self.files = {}

    def line(self, name, number):
        if name not in self.files:
            with open(name) as handle:
                self.files[name] = handle.read().split("\n")
        lines = self.files[name]
        return lines[number - 1] if 0 < number <= len(lines) else ""


def return_arm(fields, sources, text):
    """An if, else or case arm that holds a return statement.

    Verilator 5.052 places the counter of such an arm after its return, so
    the arm never counts, whether it runs or not.
    """
    if fields.get("o") in (None, "block") or not fields.get("S"):
        return False
    pattern = re.compile(text)
    return any(pattern.search(sources.line(fields["f"], n)) for n in source_lines(fields))


RULES = {"return-arm": return_arm}


# -----------------------------------------------------------------------------
# Figures
# -----------------------------------------------------------------------------
def measure(points, rows):
    """Per unit: line and branch totals, hits and exclusions."""
    sources = Sources()
    rules = [r for r in rows if "rule" in r]
    line_hits = collections.defaultdict(int)
    line_ruled = set()
    branches = collections.defaultdict(int)
    branch_ruled = collections.Counter()
    for fields, count in points:
        name = fields.get("f", "")
        if not name.startswith(RTL) or fields.get("t") not in ("line", "branch"):
            continue
        ruled = any(RULES[r["rule"]](fields, sources, r["text"]) for r in rules)
        if ruled:
            line_ruled.update((name, line) for line in source_lines(fields))
            if fields["t"] == "branch":
                branch_ruled[(name, int(fields["l"]), fields.get("n"), fields.get("o"))] += 1
            continue
        for line in source_lines(fields):
            line_hits[(name, line)] = max(line_hits[(name, line)], count)
        if fields["t"] == "branch":
            branches[(name, int(fields["l"]), fields.get("n"), fields.get("o"))] += count

    units = collections.defaultdict(lambda: collections.Counter())
    for name, line in line_ruled - set(line_hits):
        units[name.split("/")[1]]["line_excl"] += 1
    for name, _, _, _ in branch_ruled:
        units[name.split("/")[1]]["branch_excl"] += 1
    missed = []

    def tally(name, line, kind, arm, count):
        unit = units[name.split("/")[1]]
        if excluded(rows, name, line, kind, arm):
            unit[kind + "_excl"] += 1
            return
        unit[{"line": "lines", "branch": "branches"}[kind]] += 1
        unit[kind + "_hit"] += count > 0
        if count == 0:
            missed.append((name, line, kind + (" " + arm if arm else "")))

    for (name, line), count in sorted(line_hits.items()):
        tally(name, line, "line", None, count)
    for (name, line, _, arm), count in sorted(branches.items()):
        tally(name, line, "branch", arm, count)
    return units, missed


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def cover_points(points):
    """Hit count of every cover point of dv/coverage."""
    hits = collections.Counter()
    for fields, count in points:
        if not fields.get("f", "").startswith(COVER):
            continue
        if fields.get("t") == "user":
            module = fields.get("page", "").split("/")[-1]
            hits["%s.%s" % (module, fields.get("o"))] += count
        elif fields.get("t") == "covergroup":
            hits[fields.get("h")] += count
    return hits


def read_known(path):
    known = {}
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                name, _, reason = text.strip().partition(" ")
                if name and not name.startswith("#"):
                    known[name] = reason.strip()
    return known


# -----------------------------------------------------------------------------
# Report
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("database")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--tests", required=True, help="top-level list, one database per test")
    parser.add_argument("--units", nargs="*", default=[], help="databases of the unit benches")
    parser.add_argument("--data", required=True)
    parser.add_argument("--summary", required=True)
    parser.add_argument("--min", type=float, default=90.0)
    parser.add_argument("--missed", help="file for the list of uncovered lines and branches")
    args = parser.parse_args()

    known = read_known(KNOWN)
    results = []

    def result(name, ok, text):
        if ok:
            results.append("PASS  %s: %s" % (name, text))
        elif name in known:
            results.append("KNOWN %s: %s" % (name, text))
        else:
            results.append("FAIL  %s: %s" % (name, text))

    # every run must have left its database
    with open(args.tests) as handle:
        tests = [t.split()[0] for t in handle if t.strip() and not t.startswith("#")]
    expected = [os.path.join(args.data, "top", t + ".dat") for t in tests]
    expected += [os.path.join(args.data, u + ".dat") for u in args.units]
    absent = [os.path.relpath(p, args.data) for p in expected if not os.path.exists(p)]
    result("coverage-databases", not absent,
           "%d of %d runs wrote a database%s" % (len(expected) - len(absent), len(expected),
                                                 ", missing " + " ".join(absent) if absent else ""))

    rows = read_exclusions(args.exclusions)
    for row in rows:
        stale = check_exclusion(row)
        if stale:
            result("coverage-exclusion", False, "row %d (%s:%d) %s" % (row["row"], row["file"],
                                                                       row["first"], stale))

    points = list(read_points(args.database))
    units, missed = measure(points, rows)

    # per-unit table and totals
    def row(name, u):
        return "%-12s %8d of %6d %6.1f%% %8d of %6d %6.1f%% %4d %4d" % (
            name, u["line_hit"], u["lines"], percent(u["line_hit"], u["lines"]),
            u["branch_hit"], u["branches"], percent(u["branch_hit"], u["branches"]),
            u["line_excl"], u["branch_excl"])

    table = ["%-12s %17s %7s %17s %7s %9s" % ("unit", "lines", "%", "branches", "%", "excluded")]
    total = collections.Counter()
    for unit in sorted(units):
        total.update(units[unit])
        table.append(row(unit, units[unit]))
    table.append(row("total", total))
    line_pct = percent(total["line_hit"], total["lines"])
    branch_pct = percent(total["branch_hit"], total["branches"])

    if not total["lines"]:
        result("coverage", False, "no RTL points in " + args.database)
    else:
        result("coverage", line_pct >= args.min and branch_pct >= args.min,
               "lines %.1f%%, branches %.1f%% of the RTL at P = 8 against %.0f%%" % (
                   line_pct, branch_pct, args.min))

    # cover points of the test plan
    hits = cover_points(points)
    if not hits:
        result("cover-points", False, "no cover points in " + args.database)
    for name in sorted(hits):
        result("cover:" + name, hits[name] > 0, "%d hits" % hits[name])

    with open(args.summary, "w") as handle:
        handle.write("\n".join(table) + "\n\n")
        handle.write("\n".join("%8d  %s" % (hits[n], n) for n in sorted(hits)) + "\n\n")
        handle.write("\n".join(results) + "\n")
    if args.missed:
        with open(args.missed, "w") as handle:
            handle.write("\n".join("%s:%d %s" % m for m in missed) + "\n")

    print("\n".join(table))
    print()
    failed = [r for r in results if not r.startswith("PASS")]
    print("\n".join(results))
    print("%d passed, %d failed" % (len(results) - len(failed), len(failed)))
    return 1 if any(r.startswith("FAIL") for r in results) else 0


if __name__ == "__main__":
    sys.exit(main())
