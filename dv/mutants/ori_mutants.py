#!/usr/bin/env python3
"""Mutation testing and seed runs of the Oriole-NoC tests (make mutants, make seeds).

  draw    draw the 30 one-line RTL faults once (fixed seed) and write dv/mutants/mutants.tsv
          without results; run once when the table was made, kept for review
  run     apply every mutant of the table to one copy of rtl/ (build/mutants/root/rtl), each
          behind a run-time select (+ori_mut=ID; 0 runs the unmutated design), run each
          mutant's tests until one fails by a check, write build/mutants/mutants.tsv; with
          --update also write the results into dv/mutants/mutants.tsv
  seeds   run tests on further seeds (build/seeds/root)

A mutant is located by its original line (unique in its file); a mutant whose line is gone or
not unique, a copy that does not build, an unmutated run that fails, and a test that ends by
the time limit fail the run. A test ended by the time limit does not kill its mutant.
"""
import argparse
import concurrent.futures
import hashlib
import os
import random
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
SEED = 20261219
COUNT = 30
COLUMNS = ["id", "class", "file", "line", "original", "mutated", "tests", "result", "by",
           "check"]
TABLE_HEAD = [
    "# Deliberate test bugs: one-line faults planted in a copy of rtl/ (build/mutants/root/rtl)",
    "# by make mutants, never in the product. Drawn once by 'python3 dv/mutants/ori_mutants.py",
    "# draw' (fixed seed); the result columns are written by 'make mutants-update'.",
    "# Columns: id, class (control or data), file, line (when drawn), original line, mutated",
    "# line, tests run (in order), result (killed, proved, waived, survived), the killing test",
    "# or the proof or the waiver's reason, the failing check.",
]

# Generated files and packages (elaboration-time constants only) are not drawn from.
GENERATED = {"rtl/regs/ori_regs.sv", "rtl/regs/ori_regs_pkg.sv", "rtl/pkg/ori_route_tbl_pkg.sv"}

# Control logic: state machines, handshakes, arbiters, credit and pointer arithmetic, error
# handling; named by the signal a line assigns or the condition it tests.
CONTROL_RE = re.compile(
    r"(state|_st\b|\bst_|valid|vld|ready|rdy|req|gnt|grant|ack|credit|cred|ptr|cnt|count|full|"
    r"empty|err|fail|lock|busy|pop|push|fire|timeout|timer|stall|pend|drain|fence|quiesce|"
    r"epoch|outst|arb|prio|last|head|tail|clr|clear|disc|resv|hold|done|wait|level|slot|free|"
    r"avail|alloc|fsm|\ben_|_en\b|enable|inflight|poison|fatal|overflow|ovf|irq|hit|miss)",
    re.IGNORECASE)

# Unit tests per RTL folder or file, cheapest first; a unit with none names the network or
# top-level tests that reach it. The first match (longest prefix) wins.
UNIT_TESTS = {
    "rtl/common/ori_fifo.sv": ["fifo_random", "formal_sva_fifo"],
    "rtl/common/ori_rr_arb.sv": ["rr_arb_random", "formal_sva_rr_arb"],
    "rtl/common/ori_credit_counter.sv": ["credit_counter_random", "formal_sva_credit_counter"],
    "rtl/common/ori_secded": ["secded_vectors", "ni_inject_edge", "router_errors_edge_r5"],
    "rtl/common/ori_rst_sync.sv": ["cdc_rst_sync"],
    "rtl/common/ori_sync.sv": ["cdc_rst_sync", "cdc_apb_100_500"],
    "rtl/common/": ["router_random_edge_r5", "router_errors_edge_r5", "ni_inject_edge",
                    "ni_eject_edge"],
    "rtl/router/ori_router_route": ["router_errors_hub_r5", "router_random_hub_r5",
                                    "router_random_edge_r5"],
    "rtl/router/": ["router_random_edge_r5", "router_errors_edge_r5", "router_perf_edge_r5",
                    "router_perf_gating_edge_r5", "router_gating_stall_edge_r5",
                    "router_perf_edge_r0", "router_perf_gating_hub_r4"],
    "rtl/ni/ori_link_rx.sv": ["ni_link_rx_edge_dst", "ni_eject_edge", "ni_eject_errors_edge"],
    "rtl/ni/ori_ni_flit_port.sv": ["ni_inject_edge", "ni_eject_edge", "ni_eject_errors_edge"],
    "rtl/ni/ori_ni_inject.sv": ["ni_inject_edge"],
    "rtl/ni/ori_ni_eject.sv": ["ni_eject_edge", "ni_eject_errors_edge"],
    "rtl/ni/ori_ni_mi": ["mi_random_edge", "mi_directed_edge", "mi_lost_rsp_edge",
                         "mi_timeout_edge", "mi_split_r_edge", "mi_wlast_edge", "mi_region_edge"],
    "rtl/ni/ori_ni_si_lite": ["si_lite_edge"],
    "rtl/ni/ori_ni_si": ["si_random_edge", "si_directed_edge", "si_pairing_edge",
                         "si_fence_edge", "si_reset_events_edge", "si_fence_epoch_edge",
                         "si_fence_rd_edge", "si_timer_progress_edge", "si_reset_edge",
                         "si_wfull_edge", "si_quiesce_edge"],
    "rtl/cdc/ori_cdc_fifo.sv": ["cdc_fifo_400_500", "cdc_fifo_500_77", "formal_sva_cdc_fifo"],
    "rtl/cdc/ori_apb_cdc.sv": ["cdc_apb_100_500"],
    "rtl/cdc/ori_axi_cdc.sv": ["cdc_axi_mi", "cdc_axi_si", "cdc_quiesce_mi_mixed"],
    "rtl/rel/ori_cnt": ["cnt_count_edge_r5", "cnt_clear_edge_r5", "cnt_freeze_edge_r5",
                        "cnt_sat_edge_r5", "cnt_enable_edge_r5"],
    "rtl/rel/ori_err_log": ["rel_log_edge_r5", "rel_log_hub_r0"],
    "rtl/regs/ori_chain_stop.sv": ["regs_chain_n8"],
    "rtl/regs/": ["regs_global", "regs_chain_n8"],
    "rtl/tech/ori_tech_ram": ["ram_wrappers_flops"],
    "rtl/tech/ori_tech_clkgate.sv": ["router_perf_gating_edge_r5", "router_random_edge_r5"],
    "rtl/tech/": ["cdc_rst_sync"],
    "rtl/network/": ["network_traffic_hub"],
    "rtl/top/": ["top_timeout_hub", "top_hub"],
}


# Mutants proved equivalent to the original by eqy: id -> (top, wrapper). The wrapper
# instantiates the unit with concrete types; it is read with the original and with the mutated
# file.
PROOFS = {
    "24": ("ori_mut_link_tx_eqy", "dv/mutants/eqy/ori_mut_link_tx_eqy.sv"),
}

# Waived mutants (at most two): id -> reason. A waived mutant still runs its tests; it counts
# as waived only while it survives them.
WAIVERS = {
    "14": "equivalent by the register specification (counter node, entry registers and "
          "control): rd_done_q's reset value is read only at the first edge after reset, where "
          "count is 0 from the reset control register ctrl_q; not proved by eqy",
}

# Both designs are flattened and purged of internal names, so that eqy compares what the
# wrapper brings out (its outputs) and not an internal net the wrapper leaves unread.
EQY_TEMPLATE = """[gold]
read_slang -D SYNTHESIS -I {root}/rtl/include {pkg} {gold} {wrapper} --top {top}
prep -top {top}
flatten
opt_clean -purge

[gate]
read_slang -D SYNTHESIS -I {root}/rtl/include {pkg} {gate} {wrapper} --top {top}
prep -top {top}
flatten
opt_clean -purge

[partition *]
merge *

[strategy sby]
use sby
depth 5
engine smtbmc yices
"""


def prove(r, base):
    """eqy on the unit with and without the mutant (no select); returns (status, check)."""
    top, wrapper = PROOFS[r["id"]]
    work = os.path.join(base, "eqy", "m" + r["id"])
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    src = os.path.join(ROOT, r["file"])
    lines = open(src).read().split("\n")
    hits = [i for i, ln in enumerate(lines) if ln.strip() == r["original"]]
    if len(hits) != 1:
        return "error", f"original line found {len(hits)} times in {r['file']}"
    i = hits[0]
    lines[i] = lines[i][:len(lines[i]) - len(lines[i].lstrip())] + r["mutated"]
    gate = os.path.join(work, os.path.basename(src))
    with open(gate, "w") as fh:
        fh.write("\n".join(lines))
    cfg = os.path.join(work, "m.eqy")
    with open(cfg, "w") as fh:
        fh.write(EQY_TEMPLATE.format(root=ROOT, pkg=os.path.join(ROOT, "rtl/pkg/ori_pkg.sv"),
                                     gold=src, gate=gate, wrapper=os.path.join(ROOT, wrapper),
                                     top=top))
    if not shutil.which("eqy"):
        return "error", "eqy is not installed"
    try:
        p = subprocess.run(["eqy", "-f", "m.eqy"], cwd=work, stdout=subprocess.PIPE,
                           stderr=subprocess.STDOUT, text=True, timeout=900)
    except subprocess.TimeoutExpired:
        return "error", "eqy ended by the time limit of 900 s"
    with open(os.path.join(work, "eqy.log"), "w") as fh:
        fh.write(p.stdout)
    if p.returncode == 0 and "DONE (PASS" in p.stdout:
        return "proved", f"eqy: {top} with and without the mutant equivalent (sby, smtbmc)"
    return "error", f"eqy did not prove equivalence (rc {p.returncode}, {work}/eqy.log)"


def unit_tests(path):
    best = None
    for prefix, tests in UNIT_TESTS.items():
        if path.startswith(prefix) and (best is None or len(prefix) > len(best)):
            best = prefix
    return UNIT_TESTS[best] if best else []


# ---------------------------------------------------------------------------------------------
# Line parsing: a single-line assignment (LHS = RHS; LHS <= RHS; assign LHS = RHS;) or the
# condition of an if on one line. Returns (prefix, expression, suffix) or None.
LVALUE_RE = re.compile(r"^(\{[^;]*\}|[A-Za-z_]\w*(\[[^\]]*\])*(\.[A-Za-z_]\w*(\[[^\]]*\])*)*)$")


def split_code(line):
    code = line.split("//", 1)[0].rstrip()
    return code, line[len(code):]


def parse_stmt(line):
    code, comment = split_code(line)
    s = code.strip()
    if not s or s.startswith("`") or "$" in s and "$signed" not in s and "$unsigned" not in s:
        return None
    indent = code[:len(code) - len(code.lstrip())]
    m = re.match(r"^((end\s+)?else\s+)?if\s*\(", s)
    if m:
        start = m.end() - 1
        depth = 0
        for i in range(start, len(s)):
            depth += {"(": 1, ")": -1}.get(s[i], 0)
            if depth == 0:
                break
        else:
            return None
        rest = s[i + 1:].strip()
        if rest not in ("", "begin") or "rst_n" in s[start:i + 1]:
            return None
        return ("cond", indent + s[:start + 1], s[start + 1:i], s[i:] + comment)
    body = s
    head = ""
    if s.startswith("assign "):
        head, body = "assign ", s[len("assign "):]
    if not body.endswith(";") or body.count(";") != 1:
        return None
    depth = 0
    for i, ch in enumerate(body):
        if ch in "([{":
            depth += 1
        elif ch in ")]}":
            depth -= 1
        elif depth == 0 and ch == "=":
            prev = body[i - 1] if i else ""
            nxt = body[i + 1] if i + 1 < len(body) else ""
            if nxt == "=" or prev in "=!>":
                return None
            op_start = i - 1 if prev == "<" else i
            lhs = body[:op_start].strip()
            if not LVALUE_RE.match(lhs):
                return None
            rhs = body[i + 1:-1].strip()
            if not rhs:
                return None
            pre = indent + head + body[:i + 1] + " "
            return ("stmt", pre, rhs, ";" + comment)
    return None


# Mutation operators on an expression, by kind: (pattern, replacement); a pattern inside
# brackets (part selects, constant indices) is not used. A line's operator kind is drawn first
# (each applicable kind alike), then one of its mutations.
OPERATORS = {
    "relational": [(r"==", "!="), (r"!=", "=="), (r"(?<![<>=!])<=(?!=)", "<"),
                   (r"(?<![<>=!])>=(?!=)", ">"), (r"(?<![<>=!])<(?![<=])", "<="),
                   (r"(?<![<>=!-])>(?![>=])", ">=")],
    "logical": [(r"&&", "||"), (r"\|\|", "&&"), (r"(?<![&|])&(?![&])", "|"),
                (r"(?<![&|])\|(?![|])", "&"), (r"\^", "|")],
    "arithmetic": [(r"(?<![+])\+(?![+])", "-"), (r"(?<=\s)-(?=\s)", "+")],
    "constant": [(r"1'b1", "1'b0"), (r"1'b0", "1'b1"), (r"'1\b", "'0"), (r"'0\b", "'1")],
    "negation": [(r"!(?!=)", ""), (r"~(?![&|^])", "")],
}


def outside_brackets(expr, pos):
    depth = 0
    for ch in expr[:pos]:
        depth += {"[": 1, "]": -1}.get(ch, 0)
    return depth == 0


def candidates(expr, kind):
    """Mutations of expr by operator kind; a condition can be inverted, an assigned value can
    be stuck at zero."""
    out = {}
    for k, ops in OPERATORS.items():
        for pat, rep in ops:
            for m in re.finditer(pat, expr):
                if outside_brackets(expr, m.start()):
                    out.setdefault(k, set()).add(expr[:m.start()] + rep + expr[m.end():])
    if kind == "cond":
        out.setdefault("negation", set()).add("!(" + expr + ")")
    elif not re.fullmatch(r"'0|\d*'[bdh]0+|0", expr):
        out["stuck"] = {"'0"}
    return {k: sorted(v - {expr}) for k, v in sorted(out.items()) if v - {expr}}


def in_function_or_pkg(lines):
    """Flags lines inside functions (constant functions, evaluated at elaboration)."""
    flags = []
    inside = False
    for ln in lines:
        s = ln.strip()
        if re.match(r"^(virtual\s+)?function\b", s):
            inside = True
        flags.append(inside)
        if s.startswith("endfunction"):
            inside = False
    return flags


def draw(_args):
    files = []
    for dirpath, _, names in os.walk(os.path.join(ROOT, "rtl")):
        for n in names:
            rel = os.path.relpath(os.path.join(dirpath, n), ROOT)
            if n.endswith(".sv") and not n.endswith("_pkg.sv") and rel not in GENERATED:
                files.append(rel)
    files.sort()
    pools = {"control": {}, "data": {}}
    weight = {}
    for f in files:
        with open(os.path.join(ROOT, f)) as fh:
            lines = fh.read().split("\n")
        weight[f] = len(lines)
        counts = {}
        for ln in lines:
            counts[ln.strip()] = counts.get(ln.strip(), 0) + 1
        infunc = in_function_or_pkg(lines)
        for no, ln in enumerate(lines, 1):
            if infunc[no - 1] or counts[ln.strip()] != 1:
                continue
            p = parse_stmt(ln)
            if not p:
                continue
            kind, pre, expr, post = p
            subject = pre if kind == "stmt" else expr
            cls = "control" if CONTROL_RE.search(subject) else "data"
            lhs = pre.split("=")[0]
            if kind == "stmt" and re.search(r"\bunused|clk", lhs):
                continue  # lint sinks and clock wires
            muts = candidates(expr, kind)
            if muts:
                pools[cls].setdefault(f, []).append((no, ln, pre, expr, post, muts))
    rng = random.Random(SEED)
    rows = []
    used = set()
    for i in range(COUNT):
        cls = "control" if i < COUNT // 2 else "data"
        names = sorted(pools[cls])
        while True:
            f = rng.choices(names, weights=[weight[n] for n in names])[0]
            free = [c for c in pools[cls][f] if (f, c[0]) not in used]
            if free:
                break
        no, ln, pre, expr, post, muts = rng.choice(free)
        used.add((f, no))
        mut = rng.choice(muts[rng.choice(sorted(muts))])
        rows.append({
            "id": str(i + 1), "class": cls, "file": f, "line": str(no),
            "original": ln.strip(), "mutated": (pre + mut + post).strip(),
            "tests": " ".join(unit_tests(f)), "result": "", "by": "", "check": ""})
    write_table(TABLE, rows)
    for r in rows:
        print(r["id"], r["class"], r["file"], r["line"], "|", r["original"], "=>", r["mutated"])


# ---------------------------------------------------------------------------------------------
def read_table(path):
    rows = []
    with open(path) as fh:
        for ln in fh:
            if ln.startswith("#") or not ln.strip():
                continue
            cells = ln.rstrip("\n").split("\t")
            if cells[0] == "id":
                continue
            if len(cells) != len(COLUMNS):
                sys.exit(f"mutants: unparsed table line: {ln.rstrip()}")
            rows.append(dict(zip(COLUMNS, cells)))
    return rows


def write_table(path, rows):
    with open(path, "w") as fh:
        fh.write("\n".join(TABLE_HEAD) + "\n")
        fh.write("\t".join(COLUMNS) + "\n")
        for r in rows:
            fh.write("\t".join(r[c] for c in COLUMNS) + "\n")


def mirror(base, rtl_copy, test_dirs):
    """A root under base: rtl/ copied (or linked), dv/tests holding the generated tests, every
    other file of the worktree linked."""
    root = os.path.join(base, "root")
    if os.path.isdir(root):
        for keep in ("build",):
            pass
        for n in os.listdir(root):
            p = os.path.join(root, n)
            if n == "build":
                continue
            if os.path.islink(p) or os.path.isfile(p):
                os.unlink(p)
            else:
                shutil.rmtree(p)
    os.makedirs(root, exist_ok=True)
    for n in os.listdir(ROOT):
        if n in ("build", "dv", "rtl") or n.startswith(".git"):
            continue
        os.symlink(os.path.join(ROOT, n), os.path.join(root, n))
    if rtl_copy:
        shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(root, "rtl"))
    else:
        os.symlink(os.path.join(ROOT, "rtl"), os.path.join(root, "rtl"))
    os.makedirs(os.path.join(root, "dv", "tests"))
    for n in os.listdir(os.path.join(ROOT, "dv")):
        if n != "tests":
            os.symlink(os.path.join(ROOT, "dv", n), os.path.join(root, "dv", n))
    for n in os.listdir(os.path.join(ROOT, "dv", "tests")):
        os.symlink(os.path.join(ROOT, "dv", "tests", n), os.path.join(root, "dv", "tests", n))
    for name, (orig, plusargs, seed) in test_dirs.items():
        d = os.path.join(root, "dv", "tests", name)
        os.makedirs(d)
        src = os.path.join(ROOT, "dv", "tests", orig)
        for n in os.listdir(src):
            if n not in ("plusargs", "seed"):
                os.symlink(os.path.join(src, n), os.path.join(d, n))
        base_args = ""
        if os.path.isfile(os.path.join(src, "plusargs")):
            base_args = open(os.path.join(src, "plusargs")).read().strip()
        with open(os.path.join(d, "plusargs"), "w") as fh:
            fh.write((base_args + " " + plusargs).strip() + "\n")
        if seed is None and os.path.isfile(os.path.join(src, "seed")):
            shutil.copy(os.path.join(src, "seed"), os.path.join(d, "seed"))
        elif seed is not None:
            with open(os.path.join(d, "seed"), "w") as fh:
                fh.write(f"{seed}\n")
    return root


def run_test(root, name, timeout):
    """Runs one test with the project's runner; returns (status, seconds, simulation seconds,
    check)."""
    env = dict(os.environ, ORI_REUSE_BUILD="1", TEST_TIMEOUT=str(int(timeout)))
    t0 = time.time()
    p = subprocess.run(["bash", "dv/run_test.sh", name], cwd=root, env=env,
                       stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    secs = time.time() - t0
    out = os.path.join(root, "build", "tests", name)
    status = open(os.path.join(out, "status")).read().strip()
    log = os.path.join(out, "run.log")
    sim = secs
    if os.path.isfile(log):
        m = re.search(r"walltime ([\d.]+) s", open(log, errors="replace").read())
        if m:
            sim = float(m.group(1))
    c1 = sim
    if status == "PASS":
        return "PASS", secs, c1, ""
    if not os.path.isfile(log) or "build failed" in p.stdout or "prepare" in p.stdout:
        return "ERROR", secs, c1, p.stdout.strip()
    text = open(log, errors="replace").read()
    m = re.search(r"exit (\d+)", p.stdout)
    rc = int(m.group(1)) if m else -1
    if rc == 124:
        return "TIMEOUT", secs, c1, f"ended by the time limit of {int(timeout)} s"
    return "FAIL", secs, c1, first_check(text, rc)


def first_check(text, rc):
    for ln in text.split("\n"):
        if "%Error" in ln or "TEST FAILED" in ln or "%Fatal" in ln or "Assertion failed" in ln:
            m = re.search(r"assertion (\w+) failed", ln) or re.search(r"assumption (\w+) failed",
                                                                      ln)
            if m:
                return "assertion " + m.group(1)
            ln = re.sub(r"^\[?\s*[\d.]+\s*(ps|ns|us)?\]?\s*", "", ln.strip())
            # "%Error: FILE:LINE: Assertion failed in SCOPE: MESSAGE" -> "FILE:LINE: MESSAGE"
            ln = re.sub(r"%Error: (\S+:\d+): Assertion failed in [\w.$]+: ", r"\1: ", ln)
            ln = re.sub(r"\s+", " ", ln).replace("\t", " ")
            return ln[:160]
    if rc != 0:
        return f"exit code {rc}"
    return "no TEST PASSED line"


def apply_mutants(rtl_root, rows):
    """Writes every mutant into the copy behind its select; fails on a missing original."""
    by_file = {}
    for r in rows:
        by_file.setdefault(r["file"], []).append(r)
    errors = []
    for f, rs in sorted(by_file.items()):
        path = os.path.join(rtl_root, f)
        if not os.path.isfile(path):
            errors.append(f"mutant {rs[0]['id']}: {f} is gone")
            continue
        lines = open(path).read().split("\n")
        stem = re.sub(r"\W", "_", os.path.basename(f)[:-3])
        pkg = f"ori_mut_{stem}_pkg"
        for r in rs:
            hits = [i for i, ln in enumerate(lines) if ln.strip() == r["original"]]
            if len(hits) != 1:
                errors.append(f"mutant {r['id']}: original line found {len(hits)} times in {f}: "
                              f"{r['original']}")
                continue
            i = hits[0]
            p = parse_stmt(lines[i])
            q = parse_stmt(r["mutated"])
            if not p or not q or p[0] != q[0] or p[1].strip() != q[1].strip():
                errors.append(f"mutant {r['id']}: the mutated line does not parse as the same "
                              f"statement: {r['mutated']}")
                continue
            kind, pre, expr, post = p
            sel = f"({pkg}::sel == 32'd{r['id']}) ? ({q[2]}) : ({expr})"
            lines[i] = pre + ("(" + sel + ")" if kind == "stmt" else sel) + post
            r["line_now"] = str(i + 1)
        head = [
            f"package {pkg};  // deliberate test bugs: run-time select of make mutants",
            "  function automatic int unsigned read_sel();",
            "    int unsigned s;",
            "    if (!$value$plusargs(\"ori_mut=%d\", s)) s = 0;",
            "    return s;",
            "  endfunction",
            "  int unsigned sel = read_sel();",
            "endpackage",
        ]
        with open(path, "w") as fh:
            fh.write("\n".join(head + lines))
    return errors


def cpu_children():
    t = os.times()
    return t.children_user + t.children_system


def run(args):
    rows = read_table(TABLE)
    if len(rows) != COUNT:
        sys.exit(f"mutants: the table holds {len(rows)} mutants, not {COUNT}")
    base = os.path.join(ROOT, "build", "mutants")
    os.makedirs(base, exist_ok=True)
    # The tests of each mutant: its unit's tests (the table's tests column records the ones
    # run).
    for r in rows:
        r["plan"] = unit_tests(r["file"])
        if not r["plan"]:
            sys.exit(f"mutants: no tests for {r['file']}")
    tests = sorted({t for r in rows for t in r["plan"]})
    gen = {f"{t}__m0": (t, "+ori_mut=0", None) for t in tests}
    for r in rows:
        for t in r["plan"]:
            gen[f"{t}__m{r['id']}"] = (t, f"+ori_mut={r['id']}", None)
    root = mirror(base, True, gen)
    if not args.keep:
        shutil.rmtree(os.path.join(root, "build"), ignore_errors=True)
    errors = apply_mutants(os.path.join(root), rows)
    if errors:
        for e in errors:
            print("mutants: FAIL " + e)
        sys.exit(1)
    cpu0 = cpu_children()
    t_start = time.time()
    # Unmutated runs: of the first test of each mutant before its mutated runs (it builds the
    # simulator and gives the time limit), and of every test that kills a mutant, before the
    # kill counts. Each must pass.
    unmut = {}
    locks = {t: threading.Lock() for t in tests}

    def baseline(t):
        with locks[t]:
            if t not in unmut:
                st, secs, sim, chk = run_test(root, f"{t}__m0", args.timeout)
                print(f"mutants: unmutated {t}: {st} ({sim:.0f} s simulated) {chk}", flush=True)
                unmut[t] = (st, sim, chk)
            return unmut[t]

    def limit(t):
        # Five times the test's unmutated simulation (else the longest one so far), at least a
        # minute.
        sims = [b[1] for b in unmut.values() if b[0] == "PASS"]
        own = unmut.get(t, (None, None))[1]
        return max(60, 5 * (own if own else max(sims + [0])))

    def one(r):
        tried = []
        hang = []
        if r["id"] in PROOFS:
            st, chk = prove(r, base)
            return r, st, "eqy" if st == "proved" else "", chk, tried
        first = r["plan"][0]
        b = baseline(first)
        if b[0] != "PASS":
            return r, "error", first, f"unmutated run fails: {b[0]} {b[2]}", tried
        for t in r["plan"]:
            st, secs, sim, chk = run_test(root, f"{t}__m{r['id']}", limit(t))
            tried.append(t)
            if st == "FAIL":
                b = baseline(t)
                if b[0] != "PASS":
                    return r, "error", t, f"unmutated run fails: {b[0]} {b[2]}", tried
                return r, "killed", t, chk, tried
            if st == "ERROR":
                return r, "error", t, chk, tried
            if st == "TIMEOUT":
                hang.append(t)
        return r, "survived", "", ("ended by the time limit: " + " ".join(hang)) if hang else \
            "every test passed", tried

    # Mutants of the costliest benches (top level, then network) start first.
    def cost(r):
        t = r["plan"][0]
        return 0 if t.startswith("top_") else 1 if t.startswith("network_") else 2

    picked = rows
    if args.only:
        picked = [r for r in rows if r["id"] in args.only.split(",")]
    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as ex:
        for r, res, by, chk, tried in ex.map(one, sorted(picked, key=cost)):
            results.append((r, res, by, chk, tried))
            print(f"mutants: {r['id']:>2} {r['file']}:{r.get('line_now', r['line'])} {res} "
                  f"{by} {chk}", flush=True)
    cpu = cpu_children() - cpu0
    out_rows = []
    fail = 0
    for r, res, by, chk, tried in sorted(results, key=lambda x: int(x[0]["id"])):
        o = {c: r[c] for c in COLUMNS}
        o["tests"] = " ".join(tried)
        if res == "survived" and r["id"] in WAIVERS:
            o["result"], o["by"], o["check"] = "waived", WAIVERS[r["id"]], chk
        else:
            o["result"], o["by"], o["check"] = res, by, chk.replace("\t", " ")
        if o["result"] not in ("killed", "proved", "waived"):
            fail += 1
        out_rows.append(o)
    waived = [o["id"] for o in out_rows if o["result"] == "waived"]
    if len(waived) > 2:
        print(f"mutants: FAIL more than two waived: {' '.join(waived)}")
        fail += 1
    if args.only:
        # Results of the picked mutants merged into the committed table's other rows.
        picked_rows = {o["id"]: o for o in out_rows}
        out_rows = [picked_rows.get(r["id"], {c: r[c] for c in COLUMNS}) for r in rows]
    write_table(os.path.join(base, "mutants.tsv"), out_rows)
    if args.update:
        write_table(TABLE, out_rows)
    summary = {k: [o["id"] for o in out_rows if o["result"] == k]
               for k in ("killed", "proved", "waived", "survived", "error")}
    for k, ids in summary.items():
        print(f"mutants: {k}: {len(ids)} {' '.join(ids)}")
    print(f"mutants: {time.time() - t_start:.0f} s wall, {cpu:.0f} CPU-s "
          f"(table: build/mutants/mutants.tsv)")
    sys.exit(1 if fail else 0)


# ---------------------------------------------------------------------------------------------
def seeds(args):
    base = os.path.join(ROOT, "build", args.dir)
    seed_list = list(range(args.first, args.first + args.count))
    # Per test: the committed seed first (it builds the simulator), then the further seeds;
    # the tests side by side.
    gen = {}
    for t in args.tests:
        gen[f"{t}__s0"] = (t, "", None)
        for s in seed_list:
            gen[f"{t}__s{s}"] = (t, "", s)
    root = mirror(base, False, gen)
    if not args.keep:
        shutil.rmtree(os.path.join(root, "build"), ignore_errors=True)
    res = {}

    def per_test(t):
        for s in [0] + seed_list:
            n = f"{t}__s{s}"
            st, secs, _, chk = run_test(root, n, args.timeout)
            res[n] = (st, chk)
            print(f"seeds: {n}: {st} ({secs:.0f} s) {chk}", flush=True)

    with concurrent.futures.ThreadPoolExecutor(args.jobs) as ex:
        list(ex.map(per_test, args.tests))
    fail = 0
    with open(os.path.join(base, "seeds.txt"), "w") as fh:
        for t in args.tests:
            committed = res[f"{t}__s0"][0]
            bad = [(s, res[f"{t}__s{s}"]) for s in seed_list if res[f"{t}__s{s}"][0] != "PASS"]
            fail += len(bad) + (committed != "PASS")
            line = (f"{t}: committed seed {committed}, {len(seed_list) - len(bad)}/"
                    f"{len(seed_list)} further seeds passed")
            for s, (st, chk) in bad:
                line += f"; seed {s} {st}: {chk}"
            fh.write(line + "\n")
            print("seeds: " + line)
    sys.exit(1 if fail else 0)


def main():
    ap = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    sub = ap.add_subparsers(dest="cmd", required=True)
    sub.add_parser("draw")
    p = sub.add_parser("run")
    p.add_argument("--jobs", type=int, default=2)
    p.add_argument("--timeout", type=int, default=900)
    p.add_argument("--update", action="store_true")
    p.add_argument("--keep", action="store_true", help="reuse the simulators already built")
    p.add_argument("--only", default="", help="comma-separated mutant ids (no table written)")
    p = sub.add_parser("seeds")
    p.add_argument("--jobs", type=int, default=2)
    p.add_argument("--timeout", type=int, default=1800)
    p.add_argument("--first", type=int, default=101)
    p.add_argument("--count", type=int, default=20)
    p.add_argument("--keep", action="store_true", help="reuse the simulators already built")
    p.add_argument("--dir", default="seeds", help="folder under build/")
    p.add_argument("tests", nargs="+")
    args = ap.parse_args()
    {"draw": draw, "run": run, "seeds": seeds}[args.cmd](args)


if __name__ == "__main__":
    main()
