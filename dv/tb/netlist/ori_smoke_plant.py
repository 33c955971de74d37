#!/usr/bin/env python3
"""ori_smoke_plant.py: a deliberate test bug in a copy of a routed netlist (make pnr-smoke-plant).

Usage: ori_smoke_plant.py NETLIST COPY [SDF SDF_COPY]...

Writes COPY, the netlist NETLIST with one gate changed, for the check that the netlist smoke
test fails on a faulty netlist, and for each SDF a copy whose entry of that instance names the
new cell (its delays kept: the pins are the same), as the simulator's annotator checks the
cell type. The product's netlist is only read. Deliberate test bugs
(each applied to a copy under build/, never to the product):

  bug          change
  buf-to-inv   the buffer that drives the lowest bit of the first output port (in the port
               order of the top module) that a buffer drives becomes an inverter of the same
               drive strength (BUFx<n>_ASAP7_75t_R to INVx<n>_ASAP7_75t_R, pins A and Y)

Exit status 1 when no such buffer exists or the inverter cell is not a cell of the platform.
"""
import pathlib
import re
import sys

INST = re.compile(r"\b(BUFx(\d+)\w*_ASAP7_75t_R)(\s+)(\S+)(\s*\()([^;]*?)\);", re.S)
PIN_Y = re.compile(r"\.Y\(\s*(\\?[A-Za-z_][\w$]*)\s*(?:\[(\d+)\])?\s*\)")
INV_CELLS = {"1", "2", "3", "4", "5", "6", "8", "11", "13"}


def main(argv):
    if len(argv) < 3 or len(argv) % 2 == 0:
        print(__doc__)
        return 1
    text = pathlib.Path(argv[1]).read_text()
    head = re.search(r"^module\s+(\S+)\s*\((.*?)\);", text, re.S | re.M)
    if not head:
        print("ori_smoke_plant: no module header")
        return 1
    body_end = text.find("endmodule", head.end())
    body = text[head.end():body_end]
    outputs = re.findall(r"^\s*output\s+(?:\[(\d+):(\d+)\]\s+)?(\S+?)\s*;", body, re.M)
    order = [name for _, _, name in outputs]
    drivers = {}
    for match in INST.finditer(body):
        pin = PIN_Y.search(match.group(6))
        if pin and pin.group(1) in order:
            bit = int(pin.group(2) or 0)
            drivers.setdefault(pin.group(1), []).append((bit, match))
    for name in order:
        if name not in drivers:
            continue
        bit, match = min(drivers[name], key=lambda d: d[0])
        strength = match.group(2)
        if strength not in INV_CELLS:
            continue
        cell = f"INVx{strength}_ASAP7_75t_R"
        start = head.end() + match.start(1)
        end = head.end() + match.end(1)
        planted = text[:start] + cell + text[end:]
        pathlib.Path(argv[2]).write_text(planted)
        inst = match.group(4)
        sdf_name = re.sub(r"(\W)", r"\\\1", inst[1:]) if inst.startswith("\\") else inst
        for sdf, copy in zip(argv[3::2], argv[4::2]):
            text_sdf = pathlib.Path(sdf).read_text()
            entry = re.compile(r'\(CELLTYPE "' + re.escape(match.group(1)) + r'"\)(\s*\(INSTANCE '
                               + re.escape(sdf_name) + r'\))')
            text_sdf, count = entry.subn(f'(CELLTYPE "{cell}")\\1', text_sdf)
            if count != 1:
                print(f"ori_smoke_plant: {count} SDF entries of {inst} in {sdf}, expected 1")
                return 1
            pathlib.Path(copy).write_text(text_sdf)
        print(f"ori_smoke_plant: buf-to-inv: {match.group(1)} {match.group(4)} driving "
              f"{name}[{bit}] made {cell} in {argv[2]} (deliberate test bug)")
        return 0
    print("ori_smoke_plant: no buffer drives an output port")
    return 1


if __name__ == "__main__":
    sys.exit(main(sys.argv))
