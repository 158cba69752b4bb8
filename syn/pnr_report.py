#!/usr/bin/env python3
"""Table of routed figures from the make pnr runs."""
import pathlib
import re
import sys

from report import read_figures

FIELDS = ["cells", "macros", "area", "utilization", "async_pins", "setup_wc", "hold_wc",
          "setup_bc", "hold_bc", "recovery_wc", "removal_wc", "recovery_bc", "removal_bc",
          "rst2out_setup", "rst2out_hold", "unrouted", "earliest_clock", "latest_clock",
          "io_latency_wc", "io_latency_bc"]
SLACKS = ["setup_wc", "hold_wc", "setup_bc", "hold_bc", "recovery_wc", "removal_wc",
          "recovery_bc", "removal_bc", "rst2out_setup", "rst2out_hold"]
RESET = ["recovery_wc", "removal_wc", "recovery_bc", "removal_bc"]
# A design with no register has no clock arrival, one with no asynchronous
# reset pin no recovery or removal check, and most have no path from the
# reset to an output
OPTIONAL = RESET + ["rst2out_setup", "rst2out_hold", "earliest_clock", "latest_clock"]
HEAD = ("| Run | Cells | RAM macros | Area (um2) | Utilization (%) | WC setup (ps) "
        "| WC hold (ps) | BC setup (ps) | BC hold (ps) | WC recovery (ps) | WC removal (ps) "
        "| BC recovery (ps) | BC removal (ps) | Reset-to-out setup (ps) "
        "| Reset-to-out hold (ps) | DRC | Unrouted nets | Earliest register clock (ps) "
        "| Latest register clock (ps) | Port clock latency WC (ps) | Port clock latency BC (ps) |")
DRC_LINE = re.compile(r"\[INFO DRT-0199\]\s+Number of violations = (\d+)\.?$")


def show(value):
    return "none" if value is None else f"{value:.1f}"


# The router prints a count after every iteration, and the last one stands.
# The violation report it writes at the end must agree with it.
def read_drc(logs, reports):
    log = logs / "5_2_route.log"
    counts = [int(m.group(1)) for m in map(DRC_LINE.search, log.read_text().splitlines()) if m]
    if not counts:
        raise ValueError(f"{log} has no violation count")
    report = reports / "5_route_drc.rpt"
    if report.is_file():
        listed = sum(1 for line in report.read_text().splitlines()
                     if line.startswith("violation type"))
        if listed != counts[-1]:
            raise ValueError(f"{report} lists {listed} violations, the log {counts[-1]}")
    return counts[-1]


def read_run(work, name):
    logs = work / "logs" / "asap7" / name / "base"
    reports = work / "reports" / "asap7" / name / "base"
    figures = read_figures(logs / "nh_pnr.log", FIELDS, OPTIONAL)
    figures["drc"] = read_drc(logs, reports)
    return figures


def failures(fig):
    found = [f"{field} {fig[field]:.1f} ps" for field in SLACKS
             if fig[field] is not None and fig[field] < 0]
    # Every asynchronous reset pin must be timed at both corners
    if fig["async_pins"] > 0:
        found += [f"{field} missing on {fig['async_pins']:.0f} reset pins"
                  for field in RESET if fig[field] is None]
    if fig["drc"]:
        found.append(f"{fig['drc']:.0f} DRC violations")
    if fig["unrouted"]:
        found.append(f"{fig['unrouted']:.0f} unrouted nets")
    return found


def main():
    work = pathlib.Path(sys.argv[1])
    print(HEAD)
    print("|---" * (HEAD.count("|") - 1) + "|")
    failing = []
    for name in sys.argv[2:]:
        try:
            fig = read_run(work, name)
        except (OSError, ValueError) as error:
            print(f"| {name} | no report: {error} |")
            failing.append(f"{name}: no report")
            continue
        print(f"| {name} | {fig['cells']:.0f} | {fig['macros']:.0f} | {fig['area']:.0f} "
              f"| {fig['utilization']:.1f} | "
              + " | ".join(show(fig[field]) for field in SLACKS)
              + f" | {fig['drc']} | {fig['unrouted']:.0f} | {show(fig['earliest_clock'])} "
              f"| {show(fig['latest_clock'])} | {fig['io_latency_wc']:.1f} "
              f"| {fig['io_latency_bc']:.1f} |")
        failing += [f"{name}: {reason}" for reason in failures(fig)]
    for line in failing:
        print(f"pnr failed, {line}")
    sys.exit(1 if failing else 0)


if __name__ == "__main__":
    main()
