#!/usr/bin/env python3
"""Table of post-synthesis figures from syn/timing.tcl logs."""
import pathlib
import sys

GROUPS = ["reg2reg_wns", "in2reg_wns", "reg2out_wns", "in2out_wns", "recovery_wns",
          "removal_wns", "rst2out_wns"]
SETUP_GROUPS = [group for group in GROUPS if group != "removal_wns"]
FIELDS = ["cells", "area", "flops", "macros", "async_pins", "wns", "tns"] + GROUPS \
    + ["budget", "budget_stale"]
# A unit's own part of a path is judged in its own run. A path from an input
# straight to an output is judged only where the run has its budget file,
# because the block's default port delays leave it far less than the joined
# block does. Removal is a hold check, and no hold check is judged before
# the clock tree.
JUDGED = ["reg2reg_wns", "in2reg_wns", "reg2out_wns", "recovery_wns", "rst2out_wns"]
JOINED = "nh_smt"
HEAD = ("| Run | Cells | Area (um2) | Flops | RAM macros | WNS (ps) | TNS (ps) "
        "| Reg-to-reg WNS (ps) | In-to-reg WNS (ps) | Reg-to-out WNS (ps) "
        "| Port-to-port WNS (ps) | Recovery WNS (ps) | Removal WNS (ps) "
        "| Reset-to-out WNS (ps) | Budget file |")
THROUGH_HEAD = ("| Unit | Port-to-port slack in the joined block (ps) "
                "| Startpoint | Endpoint |")


def read_figures(log, fields, optional=()):
    """The nh_figure lines of one flow log; a stray or missing field fails.

    A field in optional may read none, which stands for a group with no path.
    """
    figures = {}
    for line in log.read_text().splitlines():
        if not line.startswith("nh_figure "):
            continue
        parts = line.split()
        if len(parts) != 3 or parts[1] not in fields:
            raise ValueError(f"unparsed line in {log}: {line}")
        if parts[2] == "none" and parts[1] in optional:
            figures[parts[1]] = None
            continue
        try:
            figures[parts[1]] = float(parts[2])
        except ValueError:
            raise ValueError(f"unparsed line in {log}: {line}") from None
    missing = [field for field in fields if field not in figures]
    if missing:
        raise ValueError(f"{log} lacks {', '.join(missing)}")
    return figures


def read_through(log, units):
    """Worst port-to-port path of every unit in the joined block."""
    through = {}
    for line in log.read_text().splitlines():
        if not line.startswith("nh_through "):
            continue
        parts = line.split()
        if len(parts) == 3 and parts[2] == "none":
            entry = None
        elif len(parts) == 5:
            try:
                entry = (float(parts[2]), parts[3], parts[4])
            except ValueError:
                raise ValueError(f"unparsed line in {log}: {line}") from None
        else:
            raise ValueError(f"unparsed line in {log}: {line}")
        if parts[1] not in units or parts[1] in through:
            raise ValueError(f"unexpected line in {log}: {line}")
        through[parts[1]] = entry
    missing = [unit for unit in units if unit not in through]
    if missing:
        raise ValueError(f"{log} has no port-to-port line for {', '.join(missing)}")
    return through


def timing_log(work, name):
    log = work / "logs" / "asap7" / name / "base" / "nh_timing.log"
    if not log.is_file():
        raise SystemExit(f"report: no timing log for {name} ({log})")
    return log


def show(value):
    return "none" if value is None else f"{value:.0f}"


def failures(name, fig):
    """Why a run fails; the joined block on any path, a unit on its own part."""
    found = []
    # Every asynchronous reset pin must be timed, so a run with such pins and
    # no recovery or removal path has lost its reset constraints
    if fig["async_pins"] > 0:
        found += [f"{group} missing on {fig['async_pins']:.0f} reset pins"
                  for group in ("recovery_wns", "removal_wns") if fig[group] is None]
    if fig["budget_stale"]:
        found.append(f"budget file names {fig['budget_stale']:.0f} ports the design lacks, "
                     "run make budget")
    if name == JOINED:
        judged = ["recovery_wns", "rst2out_wns"]
        if fig["wns"] < 0:
            found.append(f"WNS {fig['wns']:.1f} ps")
    else:
        judged = JUDGED + (["in2out_wns"] if fig["budget"] else [])
    found += [f"{group} {fig[group]:.1f} ps" for group in judged
              if fig[group] is not None and fig[group] < 0]
    # The setup groups cover every timed path, so the worst path must be in
    # one of them. If it is not, a path was left out of the verdict.
    grouped = [fig[group] for group in SETUP_GROUPS if fig[group] is not None]
    if not grouped or fig["wns"] < min(grouped) - 0.1:
        found.append(f"worst path ({fig['wns']:.1f} ps) in none of the path groups")
    return found


def main():
    work = pathlib.Path(sys.argv[1])
    runs = sys.argv[2:]
    print(HEAD)
    print("|---" * (HEAD.count("|") - 1) + "|")
    failing = []
    for name in runs:
        log = timing_log(work, name)
        try:
            fig = read_figures(log, FIELDS, GROUPS)
        except ValueError as error:
            raise SystemExit(f"report: {name}: {error}")
        print(f"| {name} | {fig['cells']:.0f} | {fig['area']:.0f} | {fig['flops']:.0f} "
              f"| {fig['macros']:.0f} | {fig['wns']:.0f} | {fig['tns']:.0f} | "
              + " | ".join(show(fig[group]) for group in GROUPS)
              + f" | {'yes' if fig['budget'] else 'no'} |")
        failing += [f"{name}: {reason}" for reason in failures(name, fig)]

    if runs and runs[0] == JOINED and len(runs) > 1:
        try:
            through = read_through(timing_log(work, JOINED), runs[1:])
        except ValueError as error:
            raise SystemExit(f"report: {JOINED}: {error}")
        print()
        print(THROUGH_HEAD)
        print("|---" * 4 + "|")
        for unit in runs[1:]:
            if through[unit] is None:
                print(f"| {unit} | none | | |")
            else:
                slack, start, end = through[unit]
                print(f"| {unit} | {slack:.1f} | {start} | {end} |")

    for line in failing:
        print(f"synth failed, {line}")
    sys.exit(1 if failing else 0)


if __name__ == "__main__":
    main()
