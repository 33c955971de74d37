#!/usr/bin/env python3
"""ori_pnr_table.py: the table of make pnr, from the flow's own logs and reports.

Usage: ori_pnr_table.py PARTITION=WORK_HOME...

Per partition p it reads, under its WORK_HOME (build/pnr/<p>, a link to its cache entry):
  reports/asap7/ori_noc_hub_<p>/base/ori_signoff.txt  cells, area, utilization, unrouted nets,
      setup and hold slack per corner (syn/ori_pnr_signoff.tcl)
  reports/asap7/ori_noc_hub_<p>/base/5_route_drc.rpt  the detailed router's violations
  logs/asap7/ori_noc_hub_<p>/base/*.log               "Elapsed time" and "Peak memory" of
      every step (the sign-off's in ori_signoff_time.log): run time is their sum, peak
      memory their maximum
and prints one row per partition, then per partition and step the step's time, CPU time (user
and system) and peak memory (partitions stopped before the end included), and the totals of
time and CPU over every step of every partition listed: the time and CPU of a full run from
nothing, one layout at a time. Exit status 1 when a file or a report line is missing or
does not parse, or when a partition misses the gate: an unrouted net, a router DRC
violation, a port without input or output delay, or negative setup or hold slack at WC or
BC.
"""
import pathlib
import re
import sys

SIGNOFF_KEYS = ["cells", "area_um2", "util_pct", "nets", "unrouted_nets", "ports_without_delay",
                "setup_wns_WC", "setup_tns_WC", "hold_wns_WC", "setup_wns_BC", "setup_tns_BC",
                "hold_wns_BC"]
ELAPSED = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):(\d+(?:\.\d+)?)\[h:\]min:sec\. "
                     r"CPU time: user (\d+(?:\.\d+)?) sys (\d+(?:\.\d+)?) .*"
                     r"Peak memory: (\d+)KB\.$")
SIGNOFF_KEYS += ["sdf_WC", "sdf_BC"]


class ReportError(Exception):
    pass


def read_signoff(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    lines = path.read_text().splitlines()
    if not lines or lines[-1] != "end of report":
        raise ReportError(f"{path}: no 'end of report' line")
    values = {}
    for line in lines[:-1]:
        parts = line.split()
        if len(parts) != 2:
            raise ReportError(f"{path}: unparsed line '{line}'")
        try:
            values[parts[0]] = float(parts[1])
        except ValueError as exc:
            raise ReportError(f"{path}: unparsed value in '{line}'") from exc
    for key in SIGNOFF_KEYS:
        if key not in values:
            raise ReportError(f"{path}: no line '{key}'")
    return values


def read_drc(path):
    if not path.is_file():
        raise ReportError(f"missing {path}")
    return sum(1 for line in path.read_text().splitlines()
               if line.startswith("violation type"))


def step_figures(log_dir, partial=False):
    """(step, seconds, cpu seconds, peak KB) of every completed step log, in flow order; with
    partial, a log without its time line (a stopped step) is listed apart instead of failing."""
    # ori_signoff.log is the sign-off's own output; its time is in ori_signoff_time.log.
    logs = sorted(p for p in log_dir.glob("*.log")
                  if not p.name.endswith(".tmp.log") and p.name != "ori_signoff.log")
    if not logs:
        raise ReportError(f"no step logs in {log_dir}")
    steps = []
    stopped = []
    for log in logs:
        found = False
        for line in log.read_text(errors="replace").splitlines():
            if line.startswith("Elapsed time:"):
                match = ELAPSED.match(line)
                if not match:
                    raise ReportError(f"{log}: unparsed line '{line}'")
                hours, minutes, secs, user, system, kb = match.groups()
                seconds = int(hours or 0) * 3600 + int(minutes) * 60 + float(secs)
                steps.append((log.stem, seconds, float(user) + float(system), int(kb)))
                found = True
        if not found:
            if not partial:
                raise ReportError(f"{log}: no 'Elapsed time' line")
            stopped.append(log.name)
    return logs, steps, stopped


def read_steps(log_dir):
    logs, steps, _ = step_figures(log_dir)
    seconds = sum(s[1] for s in steps)
    peak_kb = max(s[3] for s in steps)
    names = {p.name for p in logs}
    if "6_report.log" not in names or "ori_signoff_time.log" not in names:
        raise ReportError(f"{log_dir}: the final report or the sign-off step did not run")
    return seconds, peak_kb


def hms(seconds):
    minutes, secs = divmod(round(seconds), 60)
    hours, minutes = divmod(minutes, 60)
    return f"{hours}:{minutes:02}:{secs:02}"


def main(argv):
    if len(argv) < 2 or any("=" not in a for a in argv[1:]):
        print(__doc__)
        return 1
    parts = [a.split("=", 1) for a in argv[1:]]
    header = (f"{'partition':<12} {'cells':>7} {'area um2':>9} {'util %':>6} "
              f"{'WNS WC':>8} {'TNS WC':>9} {'hold BC':>8} {'DRC':>5} {'unrouted':>8} "
              f"{'run time':>9} {'peak GB':>7}  gate")
    print(header)
    status = 0
    for part, work in parts:
        work = pathlib.Path(work)
        base = f"asap7/ori_noc_hub_{part}/base"
        try:
            sig = read_signoff(work / "reports" / base / "ori_signoff.txt")
            drc = read_drc(work / "reports" / base / "5_route_drc.rpt")
            seconds, peak_kb = read_steps(work / "logs" / base)
        except ReportError as exc:
            print(f"{part:<12} not laid out or report incomplete: {exc}")
            status = 1
            continue
        misses = []
        if sig["unrouted_nets"] != 0:
            misses.append(f"{sig['unrouted_nets']:.0f} unrouted nets")
        if sig["ports_without_delay"] != 0:
            misses.append(f"{sig['ports_without_delay']:.0f} ports without delay")
        if drc != 0:
            misses.append(f"{drc} DRC violations")
        for corner in ("WC", "BC"):
            if sig[f"setup_wns_{corner}"] < 0:
                misses.append(f"setup {corner}")
            if sig[f"hold_wns_{corner}"] < 0:
                misses.append(f"hold {corner}")
        minutes, secs = divmod(round(seconds), 60)
        hours, minutes = divmod(minutes, 60)
        print(f"{part:<12} {sig['cells']:>7.0f} {sig['area_um2']:>9.1f} {sig['util_pct']:>6.1f} "
              f"{sig['setup_wns_WC']:>8.1f} {sig['setup_tns_WC']:>9.1f} "
              f"{sig['hold_wns_BC']:>8.1f} {drc:>5} {sig['unrouted_nets']:>8.0f} "
              f"{hours:>3}:{minutes:02}:{secs:02} {peak_kb / 1048576:>7.2f}  "
              f"{'met' if not misses else 'MISSED: ' + ', '.join(misses)}")
        if misses:
            status = 1
    print("slack in ps (setup at WC, hold at BC; the gate also checks setup at BC and hold at WC);"
          " run time h:mm:ss, sum of the flow's steps and the sign-off")
    print()
    print(f"{'partition':<12} {'step':<28} {'time':>9} {'CPU':>9} {'peak GB':>7}")
    total_s = total_cpu = 0.0
    for part, work in parts:
        log_dir = pathlib.Path(work) / "logs" / f"asap7/ori_noc_hub_{part}/base"
        try:
            _, steps, stopped = step_figures(log_dir, partial=True)
        except ReportError as exc:
            print(f"{part:<12} no step figures: {exc}")
            status = 1
            continue
        for step, seconds, cpu, kb in steps:
            print(f"{part:<12} {step:<28} {hms(seconds):>9} {hms(cpu):>9} {kb / 1048576:>7.2f}")
            total_s += seconds
            total_cpu += cpu
        running = sorted(p.name for p in log_dir.glob("*.tmp.log")) + stopped
        if running:
            status = 1
            print(f"{part:<12} not completed: {', '.join(running)}")
    print(f"{'all':<12} {'every step listed':<28} {hms(total_s):>9} {hms(total_cpu):>9}")
    print("time and CPU h:mm:ss (CPU: user and system of the step's process tree)")
    return status


if __name__ == "__main__":
    sys.exit(main(sys.argv))
