#!/usr/bin/env python3
"""ori_smoke_names.py: plain instance names in copies of a routed netlist and its SDF.

Usage: ori_smoke_names.py NETLIST SDF OUT_NETLIST OUT_SDF

The flow's final netlist is flat, with escaped identifiers that hold the hierarchy of the RTL
(\\u_cfg.u_regs/_1245_ ), and its SDF names them with escaped separators (u_cfg\\.u_regs\\/_1245_).
Icarus Verilog's SDF annotator takes every "." and "/" of an SDF path as a hierarchy
separator, escaped or not, so it finds none of those cells. This script writes copies of both
files in which every escaped identifier of the netlist is replaced by a plain one
(non-word characters as "_", a number appended where two would collide), in the netlist and
in the SDF's INSTANCE and INTERCONNECT paths alike. Its parser also rejects the negations in
the COND expressions of state-dependent delays, so in the copy of the SDF each COND or CONDELSE
delay becomes an unconditional IOPATH of its arc (the annotator applies the entries of an arc
in order, so the last one of the cell's listing holds); the TIMINGCHECK entries are left out,
as the simulator does not evaluate timing checks. The netlist copy gets a time unit (1 ps).
The inputs are only read. Exit status 1
when an SDF path names an escaped instance that the netlist does not have.
"""
import pathlib
import re
import sys

ESCAPED = re.compile(r"\\(\S+)(?=\s)")


def matching(text, i):
    """Index of the parenthesis that closes the one at text[i]."""
    depth = 0
    while i < len(text):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i
        i += 1
    raise SystemExit("ori_smoke_names: unbalanced SDF")


def drop_cond(text):
    """The SDF with every COND and CONDELSE delay made unconditional and without TIMINGCHECK."""
    out = []
    pos = 0
    for match in re.finditer(r"\((COND|CONDELSE|TIMINGCHECK)\b", text):
        if match.start() < pos:
            continue
        out.append(text[pos:match.start()])
        end = matching(text, match.start())
        if match.group(1) != "TIMINGCHECK":
            inner = text[match.end():end]
            iopath = inner.find("(IOPATH")
            if iopath < 0:
                raise SystemExit("ori_smoke_names: COND without IOPATH")
            out.append(inner[iopath:matching(inner, iopath) + 1])
        pos = end + 1
    out.append(text[pos:])
    return "".join(out)


def main(argv):
    if len(argv) != 5:
        print(__doc__)
        return 1
    netlist = pathlib.Path(argv[1]).read_text()
    mapping = {}
    used = set()

    def plain(name):
        if name not in mapping:
            base = re.sub(r"\W", "_", name)
            cand = base
            n = 0
            while cand in used:
                n += 1
                cand = f"{base}_{n}"
            used.add(cand)
            mapping[name] = cand
        return mapping[name]

    for word in re.findall(r"\b[A-Za-z_]\w*\b", netlist):
        used.add(word)
    # The netlist has no time unit of its own; without one the simulator gives its module the
    # default unit of one second, and the annotated path delays never take effect.
    out = "`timescale 1ps / 1ps\n" + ESCAPED.sub(lambda m: plain(m.group(1)), netlist)
    pathlib.Path(argv[3]).write_text(out)

    missing = []

    def sdf_path(token):
        # Split at the last unescaped "/" (the pin); unescape the instance part.
        parts = re.split(r"(?<!\\)/", token)
        inst = "/".join(parts[:-1]) if len(parts) > 1 else parts[0]
        pin = parts[-1] if len(parts) > 1 else None
        raw = re.sub(r"\\(.)", r"\1", inst)
        if "\\" not in inst:
            return token
        if raw not in mapping:
            missing.append(raw)
            return token
        return mapping[raw] + ("/" + pin if pin is not None else "")

    lines = []
    for line in pathlib.Path(argv[2]).read_text().splitlines():
        m = re.match(r"^(\s*\(INSTANCE )(\S+)(\).*)$", line)
        if m:
            inst = re.sub(r"\\(.)", r"\1", m.group(2))
            if "\\" in m.group(2):
                if inst not in mapping:
                    missing.append(inst)
                else:
                    line = m.group(1) + mapping[inst] + m.group(3)
        m = re.match(r"^(\s*\(INTERCONNECT )(\S+) (\S+)( .*)$", line)
        if m:
            line = m.group(1) + sdf_path(m.group(2)) + " " + sdf_path(m.group(3)) + m.group(4)
        lines.append(line)
    pathlib.Path(argv[4]).write_text(drop_cond("\n".join(lines) + "\n"))
    if missing:
        print(f"ori_smoke_names: {len(missing)} SDF names not in the netlist, e.g. {missing[0]}")
        return 1
    print(f"ori_smoke_names: {len(mapping)} escaped names replaced")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
