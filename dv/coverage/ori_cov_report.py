#!/usr/bin/env python3
"""Coverage report of make coverage (make coverage-report).

Merges build/tests/NAME/coverage.dat of every test with verilator_coverage, then counts the
RTL's line and branch points (Verilator --coverage-line: each statement block is a line point,
each arm of an if, case or ?: a branch point) per unit: each rtl/ folder, and each module of
rtl/ni. A point counts once however many instances or configurations contain it, and is
covered when any of them reached it. Points on the lines of dv/coverage/exclusions are left
out (each exclusion names a file, a line range and its reason). Prints and writes
build/coverage/report.txt (lines and branches per unit and in total, the test plan's cover
points, hit or missed) and build/coverage/uncovered.txt (every point not covered, by unit).

Fails (exit 1) when a test has no coverage data, verilator_coverage fails, a line of a data
file or of the exclusions cannot be parsed, an exclusion has no reason or matches no point,
the total is below the target, or a unit is below the target without being listed in
dv/coverage/known_below.txt (those are printed as known below target), or a cover point of
the test plan has no data.
"""
import argparse
import collections
import os
import re
import subprocess
import sys

TARGET = 90.0
ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
EXCLUSIONS = os.path.join(ROOT, "dv", "coverage", "exclusions")
KNOWN_BELOW = os.path.join(ROOT, "dv", "coverage", "known_below.txt")
TESTPLAN = os.path.join(ROOT, "doc", "testplan.rst")

# The test plan's cover points (test plan, "Top level", cover point table) and where their
# data comes from: a covergroup of ori_top_cov (coverage data), or the bench's own count
# printed as a COVERAGE line by the top-level tests.
PLAN_POINTS = [
    ("route", "cg_route"),
    ("shape", "cg_burst"),
    ("resp", "cg_resp"),
    ("occupancy", "cg_occ"),
    ("err_class", "cg_err_class"),
    ("irq", "cg_irq"),
    ("w_ahead", "log:w_ahead"),
    ("to_late", "log:to_late"),
]


class ReportError(Exception):
    pass


def parse_keys(text, where):
    if not text.startswith("\x01"):
        raise ReportError(f"{where}: unparsed coverage key")
    keys = {}
    for field in text[1:].split("\x01"):
        if "\x02" not in field:
            raise ReportError(f"{where}: unparsed coverage key field")
        k, v = field.split("\x02", 1)
        keys[k] = v
    return keys


def read_dat(path):
    points = []
    line_re = re.compile(r"^C '(.*)' (\d+)$")
    with open(path, encoding="utf-8", errors="strict") as f:
        for no, line in enumerate(f, 1):
            line = line.rstrip("\n")
            if not line or line.startswith("#"):
                continue
            m = line_re.match(line)
            if not m:
                raise ReportError(f"{path}:{no}: unparsed line")
            points.append((parse_keys(m.group(1), f"{path}:{no}"), int(m.group(2))))
    return points


def unit_of(path):
    parts = path.split("/")
    if len(parts) < 3 or parts[0] != "rtl":
        return None
    if parts[1] == "ni":
        return "rtl/ni/" + os.path.splitext(parts[2])[0]
    return "rtl/" + parts[1]


def read_exclusions():
    excl = []
    if not os.path.exists(EXCLUSIONS):
        raise ReportError("missing dv/coverage/exclusions")
    with open(EXCLUSIONS, encoding="utf-8") as f:
        for no, line in enumerate(f, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            m = re.match(r"^(\S+):(\d+)(?:-(\d+))?\s+(\S.*)$", text)
            if not m:
                raise ReportError(f"dv/coverage/exclusions:{no}: expected FILE:LINE[-LINE] REASON")
            first = int(m.group(2))
            last = int(m.group(3) or first)
            excl.append({"file": m.group(1), "first": first, "last": last,
                         "reason": m.group(4), "where": no, "used": 0})
    return excl


def read_known_below():
    known = {}
    if os.path.exists(KNOWN_BELOW):
        with open(KNOWN_BELOW, encoding="utf-8") as f:
            for line in f:
                text = line.strip()
                if text and not text.startswith("#"):
                    known[text.split()[0]] = text
    return known


def pct(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("--build", default="build")
    ap.add_argument("--tests", required=True)
    args = ap.parse_args()
    out_dir = os.path.join(args.build, "coverage")
    os.makedirs(out_dir, exist_ok=True)
    errors = []

    tests = args.tests.split()
    if not tests:
        raise ReportError("no test named")
    # A test of dv/tests/known_failing.txt (listed in the known-issues list) may end without
    # coverage data (a time-out or a crash); its absence is reported, and the figures are those
    # of the other tests. Any other test without data fails the target.
    known_failing = set()
    kf_path = os.path.join(ROOT, "dv", "tests", "known_failing.txt")
    if os.path.isfile(kf_path):
        with open(kf_path, encoding="utf-8") as f:
            for line in f:
                if line.strip() and not line.startswith("#"):
                    known_failing.add(line.split()[0])
    dats = []
    no_data_known = []
    for t in tests:
        p = os.path.join(args.build, "tests", t, "coverage.dat")
        if os.path.isfile(p) and os.path.getsize(p) > 0:
            dats.append(p)
        elif t in known_failing:
            no_data_known.append(t)
        else:
            errors.append(f"missing coverage data of test {t} (failed to build or run?)")
    merged = os.path.join(out_dir, "merged.dat")
    if dats:
        r = subprocess.run(["verilator_coverage", "--write", merged] + dats,
                           capture_output=True, text=True)
        if r.returncode != 0:
            raise ReportError("verilator_coverage --write failed: " + r.stderr.strip())
    if not os.path.isfile(merged):
        raise ReportError("no merged coverage data")

    excl = read_exclusions()
    known = read_known_below()

    # point key -> [unit, file, line, kind, count, excluded]
    rtl = {}
    user = collections.defaultdict(lambda: [0, 0])  # (group, point) -> [bins hit, bins]
    user_bins = collections.defaultdict(dict)  # (group, point) -> bin -> count
    for keys, count in read_dat(merged):
        f = keys.get("f", "")
        t = keys.get("t", "")
        if t in ("line", "branch") and f.startswith("rtl/"):
            line = int(keys.get("l", "0"))
            key = (f, t, line, keys.get("n", ""), keys.get("o", ""))
            if key not in rtl:
                rtl[key] = [unit_of(f), f, line, t, keys.get("o", ""), 0, None]
            rtl[key][5] += count
        elif t not in ("line", "branch", "toggle", "expr"):
            page = keys.get("page", "")
            name = page.split("/", 1)[-1]
            group = (name, keys.get("o", ""))
            user_bins[group][keys.get("bin", keys.get("l", ""))] = count

    for p in rtl.values():
        for e in excl:
            if p[1] == e["file"] and e["first"] <= p[2] <= e["last"]:
                p[6] = e
                e["used"] += 1
                break
    for e in excl:
        if not e["used"]:
            errors.append(f"dv/coverage/exclusions:{e['where']}: matches no coverage point")

    units = collections.defaultdict(lambda: {"line": [0, 0], "branch": [0, 0], "excl": 0})
    for p in rtl.values():
        u = units[p[0]]
        if p[6] is not None:
            u["excl"] += 1
            continue
        u[p[3]][1] += 1
        if p[5] > 0:
            u[p[3]][0] += 1

    lines = []
    lines.append(f"Coverage of the RTL from {len(dats)} of {len(tests)} tests "
                 f"(target {TARGET:.0f} % of lines and of branches in total and per unit)")
    lines.append(f"{'unit':34s} {'lines':>17s} {'branches':>17s} {'excluded':>8s}  status")
    tot = {"line": [0, 0], "branch": [0, 0], "excl": 0}
    for name in sorted(units):
        u = units[name]
        for k in ("line", "branch"):
            tot[k][0] += u[k][0]
            tot[k][1] += u[k][1]
        tot["excl"] += u["excl"]
        lp = pct(*u["line"])
        bp = pct(*u["branch"])
        below = lp < TARGET or bp < TARGET
        if not below:
            status = "ok"
        elif name in known:
            status = "known below target (dv/coverage/known_below.txt)"
        else:
            status = "BELOW TARGET"
            errors.append(f"{name}: lines {lp:.1f} %, branches {bp:.1f} %, below {TARGET:.0f} %")
        lines.append(f"{name:34s} {u['line'][0]:6d}/{u['line'][1]:6d} {lp:5.1f}% "
                     f"{u['branch'][0]:6d}/{u['branch'][1]:6d} {bp:5.1f}% {u['excl']:8d}  {status}")
    lp = pct(*tot["line"])
    bp = pct(*tot["branch"])
    tstatus = "ok" if lp >= TARGET and bp >= TARGET else "BELOW TARGET"
    if tstatus != "ok":
        errors.append(f"total: lines {lp:.1f} %, branches {bp:.1f} %, below {TARGET:.0f} %")
    lines.append(f"{'total':34s} {tot['line'][0]:6d}/{tot['line'][1]:6d} {lp:5.1f}% "
                 f"{tot['branch'][0]:6d}/{tot['branch'][1]:6d} {bp:5.1f}% {tot['excl']:8d}  {tstatus}")
    for name in sorted(known):
        if name in units:
            u = units[name]
            if pct(*u["line"]) >= TARGET and pct(*u["branch"]) >= TARGET:
                lines.append(f"note: {name} is listed in dv/coverage/known_below.txt and meets the target")
        else:
            lines.append(f"note: {name} of dv/coverage/known_below.txt has no coverage point")

    # Cover points of the test plan.
    lines.append("")
    lines.append("Cover points of the test plan (test plan, \"Top level\"):")
    plan_text = open(TESTPLAN, encoding="utf-8").read() if os.path.exists(TESTPLAN) else ""
    log_counts = collections.defaultdict(int)
    log_seen = set()
    for t in tests:
        p = os.path.join(args.build, "tests", t, "run.log")
        if not os.path.isfile(p):
            continue
        with open(p, encoding="utf-8", errors="replace") as f:
            for line in f:
                m = re.match(r"^COVERAGE w_ahead (\d+) .*; to_late (\d+)", line)
                if m:
                    log_seen.add(t)
                    log_counts["w_ahead"] += int(m.group(1))
                    log_counts["to_late"] += int(m.group(2))
    groups = collections.defaultdict(list)
    for (name, point), bins in user_bins.items():
        groups[name.split("::")[-1]].append((point, bins))
    for plan_name, source in PLAN_POINTS:
        in_plan = f"``{plan_name}``" in plan_text
        where = "in the test plan" if in_plan else "NOT IN THE TEST PLAN"
        if source.startswith("log:"):
            if not log_seen:
                errors.append(f"cover point {plan_name}: no COVERAGE line in any run log")
                lines.append(f"  {plan_name:10s} no data ({where})")
                continue
            n = log_counts[source[4:]]
            lines.append(f"  {plan_name:10s} {'hit' if n else 'MISSED':6s} {n} times in "
                         f"{len(log_seen)} tests (bench count; {where})")
            continue
        found = [(k, v) for k, v in groups.items() if source in k]
        if not found:
            errors.append(f"cover point {plan_name}: no coverage data of covergroup {source}")
            lines.append(f"  {plan_name:10s} no data ({where})")
            continue
        for gname, pts in sorted(found):
            for point, bins in sorted(pts):
                hit = sum(1 for c in bins.values() if c > 0)
                state = "hit" if hit == len(bins) else ("MISSED" if hit == 0 else "partly")
                lines.append(f"  {plan_name:10s} {gname}.{point}: {hit} of {len(bins)} bins "
                             f"{state} ({where})")
    others = sorted(k for k in groups if not any(s in k for _, s in PLAN_POINTS))
    for gname in others:
        for point, bins in sorted(groups[gname]):
            hit = sum(1 for c in bins.values() if c > 0)
            lines.append(f"  (not a test plan cover point) {gname}.{point}: {hit} of "
                         f"{len(bins)} hit")

    unc = []
    for p in sorted(rtl.values(), key=lambda p: (p[0], p[1], p[2])):
        if p[5] == 0 and p[6] is None:
            unc.append(f"{p[0]}  {p[1]}:{p[2]}  {p[3]} {p[4]}")
    with open(os.path.join(out_dir, "uncovered.txt"), "w", encoding="utf-8") as f:
        f.write("\n".join(unc) + "\n")
    lines.append("")
    lines.append(f"{len(unc)} points not covered: {out_dir}/uncovered.txt")
    for t in no_data_known:
        lines.append(f"note: no coverage data of {t} (in dv/tests/known_failing.txt); "
                     "the figures exclude it")
    if errors:
        lines.append("")
        lines.extend("FAIL: " + e for e in errors)
    lines.append("coverage: " + ("FAIL" if errors else "PASS"))
    text = "\n".join(lines) + "\n"
    with open(os.path.join(out_dir, "report.txt"), "w", encoding="utf-8") as f:
        f.write(text)
    sys.stdout.write(text)
    return 1 if errors else 0


if __name__ == "__main__":
    try:
        sys.exit(main())
    except (ReportError, OSError, UnicodeDecodeError, ValueError) as exc:
        print(f"coverage: FAIL: {exc}")
        sys.exit(1)
