#!/usr/bin/env python3
"""Largest contributors per unit instance, from the coarse netlist of make synth.

    syn/ori_synth_units.py MEM_JSON TOP OUT
    syn/ori_synth_units.py --cells SYNTH_STAT TOP OUT

MEM_JSON is the design that the flow's synthesis step writes after its coarse pass
(results/.../mem.json: word-level cells, kept modules named <type>$<instance path>, cells
of flattened submodules named $flatten\\<instance>.\\<instance>.<cell>). Every cell is
assigned to the unit instance of its full instance path by the unit rules of
syn/ori_synth_report.tcl (router, MI, SI, crossing, NI flit port, chain stop, error log,
counter node, register unit, ...), and counted by kind:

    flop bits        $dff, $dffe, $adff, $adffe, $sdff*, $aldff*, $dffsr* (WIDTH)
    memory bits      $mem_v2 (WIDTH x SIZE)
    mux bits         two-input multiplexer bits: $mux WIDTH, $pmux WIDTH x S_WIDTH,
                     $bmux WIDTH x (2^S_WIDTH - 1), $shiftx and $demux A_WIDTH
    eq compares      $eq, $ne, $eqx, $nex: count and operand bits
    alu bits         $alu, $macc, $add, $sub, $lt, $le, $gt, $ge (adders, counters and
                     magnitude compares, which the coarse pass merges into $alu): Y_WIDTH
                     or the widest operand

Writes OUT: one row per unit instance, then per unit instance the five sub-blocks (the
instance path one level below the unit's root) with the most flop bits and the five with
the most mux bits. These are word-level counts before technology mapping, so they rank the
contributors; the cells and area of a unit are the report's (synth_report.txt). Fails on a
missing or unreadable file, a module name without an instance path below the top, or a cell
that no rule assigns.

With --cells, SYNTH_STAT is the statistics file of a hierarchical synthesis run
(reports/.../synth_stat.txt, Yosys stat with a liberty: one section per kept module,
"=== <type>$<instance path> ===" with its own mapped cells on the "<count> <area> cells"
line, then the design hierarchy with the total). OUT gets one row per kept module (instance
path below TOP, its own cells and area, without its kept submodules; cells of flattened
submodules are counted in the module that holds them), the subtotal per unit instance by
the same unit rules, and the total. Fails on a missing file, a section without its cells
line, or a total that is not the sum of the modules.
"""
import collections
import json
import re
import sys

# Unit rules: the first whose pattern matches the instance path names the unit; the group is
# the index of the instance. Same order and meaning as the rules of ori_synth_report.tcl.
UNIT_RULES = [
    ("router", r"u_network\.g_router\[(\d+)\]\.u_router(?:\.|$)"),
    ("network_links", r"u_network(?:\.|$)()"),
    ("mi", r"g_ep\[(\d+)\]\.u_ep\.g_mi\.u_ni_mi(?:\.|$)"),
    ("si", r"g_ep\[(\d+)\]\.u_ep\.g_si\.u_ni_si(?:\.|$)"),
    ("axi_cdc", r"g_ep\[(\d+)\]\.u_ep\.g_[ms]i\.u_axi_cdc(?:\.|$)"),
    ("ni_flit_port", r"g_ep\[(\d+)\]\.u_ep\.u_flit_port(?:\.|$)"),
    ("ni_glue", r"g_ep\[(\d+)\]\.u_ep(?:\.|$)"),
    ("apb_cdc", r"u_apb_cdc(?:\.|$)()"),
    ("register_unit", r"u_cfg(?:\.|$)()"),
    ("chain_stop", r"g_node\[(\d+)\]\.u_node\.u_chain_stop(?:\.|$)"),
    ("error_log", r"g_node\[(\d+)\]\.u_node\.u_err_log(?:\.|$)"),
    ("counter_node", r"g_node\[(\d+)\]\.u_node\.u_cnt_node(?:\.|$)"),
    ("node_glue", r"g_node\[(\d+)\]\.u_node(?:\.|$)"),
    ("reset_sync", r"u_rst_sync_[a-z]+(?:\.|$)()"),
    # Synthesis wrapper of one MI with its flit port (syn/mi, make synth-mi); its top holds
    # no logic of its own, so its own cells are the flit port's flattened injection side.
    ("mi", r"^u_ni_mi(?:\.|$)()"),
    ("ni_flit_port", r"^u_flit_port(?:\.|$)()"),
    ("top_glue", r"()"),
]
RULES = [(u, re.compile(p)) for u, p in UNIT_RULES]
FLOPS = ("$dff", "$dffe", "$adff", "$adffe", "$sdff", "$sdffe", "$sdffce", "$aldff",
         "$aldffe", "$dffsr", "$dffsre")
EQS = ("$eq", "$ne", "$eqx", "$nex")
ALUS = ("$alu", "$macc", "$add", "$sub", "$lt", "$le", "$gt", "$ge")
KINDS = ("flop", "mem", "mux", "eq_n", "eq_bits", "alu")


def fail(msg):
    print(f"ori_synth_units: {msg}")
    sys.exit(1)


def param(cell, name):
    """Integer value of a parameter (binary string in Yosys JSON), 0 when absent."""
    v = cell.get("parameters", {}).get(name)
    if v is None:
        return 0
    if isinstance(v, int):
        return v
    try:
        return int(v, 2)
    except ValueError:
        fail(f"parameter {name} = {v!r} is not a number")
    return 0


def kind_of(cell):
    """(kind, amount) pairs of one primitive cell."""
    t = cell["type"]
    if t in FLOPS:
        return [("flop", param(cell, "WIDTH"))]
    if t == "$mem_v2":
        return [("mem", param(cell, "WIDTH") * param(cell, "SIZE"))]
    if t == "$mux":
        return [("mux", param(cell, "WIDTH"))]
    if t == "$pmux":
        return [("mux", param(cell, "WIDTH") * param(cell, "S_WIDTH"))]
    if t == "$bmux":
        return [("mux", param(cell, "WIDTH") * ((1 << param(cell, "S_WIDTH")) - 1))]
    if t in ("$shiftx", "$demux"):
        return [("mux", param(cell, "A_WIDTH"))]
    if t in EQS:
        return [("eq_n", 1), ("eq_bits", max(param(cell, "A_WIDTH"), param(cell, "B_WIDTH")))]
    if t in ALUS:
        w = param(cell, "Y_WIDTH") or max(param(cell, "A_WIDTH"), param(cell, "B_WIDTH"))
        return [("alu", w)]
    return []


def cell_path(cell_name):
    """Instance path inside its module of a flattened cell ('' for the module's own cells):
    the dot-separated components before the first one that starts with '$', without the
    escape backslashes (a generate scope and its instance may share one escaped name)."""
    name = cell_name
    if name.startswith("$flatten"):
        name = name[len("$flatten"):]
    parts = []
    for part in name.split("."):
        if part.startswith("$") or not part:
            break
        parts.append(part.replace("\\", ""))
    return ".".join(parts)


def classify(path):
    for unit, rx in RULES:
        m = rx.search(path)
        if m:
            idx = m.group(1) if m.groups() else ""
            root_end = m.end()
            rest = path[root_end:]
            sub = rest.split(".")[0] if rest else "(own)"
            return unit, idx, sub
    fail(f"no rule for instance path {path!r}")
    return None


def cells_main(src, top, out):
    """Cells per kept module of a hierarchical synth_stat.txt (see the module docstring)."""
    try:
        with open(src) as fh:
            text = fh.read()
    except OSError as e:
        fail(f"cannot read {src}: {e}")
    sections = re.split(r"^=== (.+) ===$", text, flags=re.M)
    rows = []
    total = None
    for name, body in zip(sections[1::2], sections[2::2]):
        m = re.search(r"^\s*(\d+)\s+([0-9.E+-]+)\s+cells$", body, flags=re.M)
        if not m:
            fail(f"section {name!r} has no cells line")
        cells = int(m.group(1))
        a = re.search(r"^\s*Chip area for (?:top )?module '.*': ([0-9.]+)$", body, flags=re.M)
        area = float(a.group(1)) if a else float(m.group(2))
        if name == "design hierarchy":
            total = (cells, area)
            continue
        if name == top:
            path = ""
        elif "$" in name and name.split("$", 1)[1].startswith(top + "."):
            path = name.split("$", 1)[1][len(top) + 1:]
        else:
            fail(f"module {name!r} has no instance path below {top}")
        rows.append((path, cells, area))
    if not rows:
        fail(f"{src} holds no module sections")
    if total is None:
        if len(rows) != 1:
            fail(f"{src} has no design hierarchy section")
        total = rows[0][1:]
    if sum(r[1] for r in rows) != total[0]:
        fail(f"total {total[0]} is not the sum of the modules ({sum(r[1] for r in rows)})")
    units = collections.Counter()
    for path, cells, _ in rows:
        unit, idx, _ = classify(path)
        units[f"{unit} {idx}".strip()] += cells
    lines = [f"== cells per kept module, own cells without kept submodules ({src})",
             f"{'instance':60s} {'cells':>7s} {'area_um2':>9s}"]
    for path, cells, area in sorted(rows):
        lines.append(f"{(path or '(top: ' + top + ')'):60s} {cells:7d} {area:9.1f}")
    lines.append("")
    lines.append("== cells per unit instance")
    for u, c in units.items():
        lines.append(f"{u:60s} {c:7d}")
    lines.append(f"{'total':60s} {total[0]:7d} {total[1]:9.1f}")
    lines.append("")
    lines.append("end of cells per module")
    with open(out, "w") as fh:
        fh.write("\n".join(lines) + "\n")
    print("\n".join(lines))


def main():
    if len(sys.argv) == 5 and sys.argv[1] == "--cells":
        cells_main(*sys.argv[2:])
        return
    if len(sys.argv) != 4:
        fail("usage: ori_synth_units.py MEM_JSON TOP OUT")
    src, top, out = sys.argv[1:]
    try:
        with open(src) as fh:
            design = json.load(fh)
    except (OSError, ValueError) as e:
        fail(f"cannot read {src}: {e}")
    modules = design.get("modules")
    if not modules:
        fail(f"{src} holds no modules")
    totals = collections.defaultdict(lambda: collections.Counter())
    subs = collections.defaultdict(lambda: collections.Counter())
    for mname, mod in modules.items():
        if mname == top:
            mpath = ""
        elif "$" in mname and mname.split("$", 1)[1].startswith(top + "."):
            mpath = mname.split("$", 1)[1][len(top) + 1:]
        else:
            fail(f"module {mname!r} has no instance path below {top}")
        for cname, cell in mod.get("cells", {}).items():
            if not cell["type"].startswith("$"):
                continue  # a kept submodule: counted in its own module
            amounts = kind_of(cell)
            if not amounts:
                continue
            inner = cell_path(cname)
            path = ".".join(p for p in (mpath, inner) if p)
            unit, idx, sub = classify(path)
            for k, a in amounts:
                totals[(unit, idx)][k] += a
                subs[(unit, idx, sub)][k] += a
    order = {u: i for i, (u, _) in enumerate(UNIT_RULES)}

    def key(k):
        return (order[k[0]], int(k[1]) if k[1].isdigit() else -1)

    lines = [f"== unit instances, word-level cells after the coarse pass ({src})",
             f"{'unit':15s} {'index':>5s} {'flop_bits':>9s} {'mem_bits':>8s} "
             f"{'mux_bits':>9s} {'eq_cmp':>6s} {'eq_bits':>8s} {'alu_bits':>8s}"]
    for k in sorted(totals, key=key):
        c = totals[k]
        lines.append(f"{k[0]:15s} {k[1]:>5s} {c['flop']:9d} {c['mem']:8d} {c['mux']:9d} "
                     f"{c['eq_n']:6d} {c['eq_bits']:8d} {c['alu']:8d}")
    lines.append("")
    lines.append("== sub-blocks per unit instance: five with most flop bits, five with most mux bits")
    for k in sorted(totals, key=key):
        own = {s: c for (u, i, s), c in subs.items() if (u, i) == k[:2]}
        for kind in ("flop", "mux"):
            top5 = sorted(own.items(), key=lambda x: -x[1][kind])[:5]
            desc = ", ".join(f"{s} {c[kind]}" for s, c in top5 if c[kind])
            lines.append(f"{k[0]:15s} {k[1]:>5s} {kind:5s} {desc or '-'}")
    lines.append("")
    lines.append("end of unit contributors")
    with open(out, "w") as fh:
        fh.write("\n".join(lines) + "\n")
    print("\n".join(lines))


if __name__ == "__main__":
    main()
