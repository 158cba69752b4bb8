#!/usr/bin/env python3
"""Table of post-synthesis figures from syn/timing.tcl logs."""
import pathlib
import sys

FIELDS = ["cells", "area", "flops", "macros", "wns", "tns", "reg2reg_wns"]
HEAD = "| Run | Cells | Area (um2) | Flops | RAM macros | WNS (ps) | TNS (ps) | Reg-to-reg WNS (ps) |"


def read_figures(log, fields):
    """The nh_figure lines of one flow log; a stray or missing field fails."""
    figures = {}
    for line in log.read_text().splitlines():
        if not line.startswith("nh_figure "):
            continue
        parts = line.split()
        if len(parts) != 3 or parts[1] not in fields:
            raise ValueError(f"unparsed line in {log}: {line}")
        figures[parts[1]] = float(parts[2])
    missing = [field for field in fields if field not in figures]
    if missing:
        raise ValueError(f"{log} lacks {', '.join(missing)}")
    return figures


def read_run(work, name):
    log = work / "logs" / "asap7" / name / "base" / "nh_timing.log"
    if not log.is_file():
        raise SystemExit(f"report: no timing log for {name} ({log})")
    try:
        return read_figures(log, FIELDS)
    except ValueError as error:
        raise SystemExit(f"report: {name}: {error}")


def main():
    work = pathlib.Path(sys.argv[1])
    runs = sys.argv[2:]
    print(HEAD)
    print("|---" * (len(FIELDS) + 1) + "|")
    failing = []
    for name in runs:
        fig = read_run(work, name)
        print(f"| {name} | {fig['cells']:.0f} | {fig['area']:.0f} | {fig['flops']:.0f} "
              f"| {fig['macros']:.0f} | {fig['wns']:.0f} | {fig['tns']:.0f} "
              f"| {fig['reg2reg_wns']:.0f} |")
        if fig["wns"] < 0:
            failing.append(name)
    if failing:
        print(f"negative setup slack: {' '.join(failing)}")
        sys.exit(1)


if __name__ == "__main__":
    main()
