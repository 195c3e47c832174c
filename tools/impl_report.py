#!/usr/bin/env python3
"""Reads the reports of make synth and make pnr; anything missing or unparsed fails."""
import glob
import os
import re
import sys

problems = []


def read(path):
    try:
        with open(path) as handle:
            return handle.read()
    except OSError:
        problems.append(f"missing {path}")
        return ""


def number(text, pattern, what):
    found = re.findall(pattern, text, re.M)
    if not found:
        problems.append(f"no {what}")
        return None
    return float(found[-1])


def estimate_slack(log):
    met = re.search(r"FLOW-040\].*is met with ([\d.]+) ps to spare", log)
    if met:
        return float(met.group(1))
    missed = re.search(r"FLOW-040\].*missed by ([\d.]+) ps", log)
    if missed:
        return -float(missed.group(1))
    problems.append("no slack in FLOW-040")
    return None


def synth_figures(folder, log):
    results = read(f"{folder}/results.txt")
    return {
        "cells": number(results, r"^cells (\d+)", "cell count"),
        "registers": number(results, r"^registers (\d+)", "register count"),
        "area": number(results, r"^area ([\d.]+)", "area"),
        "estimate_slack": estimate_slack(read(log)),
    }


def synth_report(folder):
    figures = synth_figures(folder, folder + ".log")
    print(" ".join(f"{k}={v}" for k, v in figures.items()))
    cells = read(f"{folder}/cells.txt")
    modules = re.findall(r"^=== (\S+) ===\n(?:.*\n)*?\s+(\d+)\s+([\d.]+) cells", cells, re.M)
    print(f"{'module':32} {'cells':>8} {'area':>12}")
    for module, count, area in modules:
        print(f"{module:32} {count:>8} {area:>12}")
    paths = sorted(glob.glob(f"{folder}/unit_path.*.txt"))
    if not modules or len(paths) != len(modules) - 1:
        problems.append(f"{len(paths)} unit path reports for {len(modules) - 1} kept units")
    print(f"{'worst path into unit (ideal clocks, no repair)':48} {'slack':>10}")
    for path in paths:
        slack = number(read(path), r"^Endpoint .*, slack (-?[\d.]+)", f"slack in {path}")
        print(f"{os.path.basename(path)[10:-4]:48} {slack}")
    return figures["estimate_slack"] is not None and figures["estimate_slack"] >= 0


def unit_report(folder, module=None):
    unit = module or os.path.basename(folder.rstrip("/"))
    figures = synth_figures(f"{folder}/synth", f"{folder}/synth.log")
    base = f"{folder}/layout"
    route = read(f"{base}/reports/asap7/{unit}/base/bcp_route.rpt")
    for corner in ("WC", "BC"):
        for kind in ("setup", "hold"):
            figures[f"{kind}_{corner}"] = number(route, rf"^{kind}_slack {corner} (-?[\d.]+)", f"{kind} slack {corner}")
    figures["nets"] = number(route, r"^signal_nets (\d+)", "net count")
    figures["unrouted"] = number(route, r"^unrouted_nets (\d+)", "unrouted count")
    figures["drc"] = number(read(f"{base}/logs/asap7/{unit}/base/5_2_route.log"),
                            r"Number of violations = (\d+)", "router violation count")
    for check in ("eq_synth", "eq_route"):
        figures[check] = number(read(f"{folder}/{check}/exit_code"), r"^(\d+)", f"{check} exit code")
    limits = {"setup_WC": 0, "hold_WC": 0, "setup_BC": 0, "hold_BC": 0}
    for key, least in limits.items():
        if figures[key] is not None and figures[key] < least:
            problems.append(f"{key} negative")
    for key in ("unrouted", "drc", "eq_synth", "eq_route"):
        if figures[key] is not None and figures[key] != 0:
            problems.append(f"{key} {figures[key]:g}")
    verdict = "FAIL" if problems else "PASS"
    text = " ".join(f"{k}={v:g}" if v is not None else f"{k}=none" for k, v in figures.items())
    print(f"{verdict} {os.path.basename(folder.rstrip('/'))} {text}" + (f" ({'; '.join(problems)})" if problems else ""))
    return not problems


if __name__ == "__main__":
    passed = synth_report(sys.argv[2]) if sys.argv[1] == "synth" else unit_report(*sys.argv[2:4])
    if problems and sys.argv[1] == "synth":
        print("FAIL " + "; ".join(problems))
    sys.exit(0 if passed and not problems else 1)
