#!/usr/bin/env python3
"""Layout summary"""

import sys

CORNERS = ("WC", "BC")
KEYS = [f"slack_{check}_{corner}" for corner in CORNERS for check in ("setup", "hold", "hold_out")]
KEYS += ["nets_signal", "nets_routed", "nets_unrouted", "drc_violations"]


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: layout_figures.py 6_layout.rpt")
    path = sys.argv[1]
    try:
        with open(path, encoding="utf-8") as report:
            lines = report.read().splitlines()
    except OSError as error:
        sys.exit(f"layout: no figures: {error}")

    figures = {}
    paths = {}
    for line in lines:
        words = line.split()
        if len(words) == 2:
            figures[words[0]] = words[1]
        elif len(words) == 3 and words[0].startswith("path_"):
            paths[words[0]] = f"{words[1]} to {words[2]}"

    # Check that every section was written
    missing = [key for key in KEYS if key not in figures]
    if missing:
        sys.exit(f"layout: {path} lacks {', '.join(missing)}")

    failures = []
    print(f"{'corner':8}{'setup slack (ps)':>18}{'hold slack (ps)':>18}")
    for corner in CORNERS:
        setup = float(figures[f"slack_setup_{corner}"])
        hold = float(figures[f"slack_hold_{corner}"])
        print(f"{corner:8}{setup:18.2f}{hold:18.2f}")
        for check in ("setup", "hold"):
            print(f"  worst {check}: {paths.get(f'path_{check}_{corner}', 'not reported')}")
        output_hold = float(figures[f"slack_hold_out_{corner}"])
        print(f"  output hold slack {output_hold:.2f} ps: "
              f"{paths.get(f'path_hold_out_{corner}', 'not reported')}")
        if setup < 0:
            failures.append(f"setup fails at {corner}")
        if hold < 0 or output_hold < 0:
            failures.append(f"hold fails at {corner}")

    signal = int(figures["nets_signal"])
    routed = int(figures["nets_routed"])
    drc = int(figures["drc_violations"])
    print(f"routed nets     {routed} of {signal}")
    print(f"DRC violations  {drc}")
    if routed != signal or int(figures["nets_unrouted"]) != 0:
        failures.append(f"{signal - routed} nets unrouted")
    if drc != 0:
        failures.append(f"{drc} DRC violations")

    if failures:
        sys.exit("layout: " + ", ".join(failures))
    print("layout: every goal met")


if __name__ == "__main__":
    main()
