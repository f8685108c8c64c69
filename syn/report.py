#!/usr/bin/env python3
# ============================================================================
# report.py : cell, macro and slack tables from synthesis and layout
# ============================================================================
"""Summarize make synth (default) or make pnr (--pnr TOP ...) results."""

import argparse
import pathlib
import re
import sys

SLICES = 8


def read_hierarchy(stat_path):
    """Return (per-module totals, per-type totals) of the design hierarchy."""
    if not stat_path.exists():
        return {}, {}
    lines = stat_path.read_text().splitlines()
    headers = [i for i, line in enumerate(lines) if line.startswith("=== ")]
    hierarchy = [i for i in headers if "design hierarchy" in lines[i]]
    start = hierarchy[0] if hierarchy else headers[-1]
    modules = {}
    types = {}
    in_types = False
    for line in lines[start:]:
        fields = line.split()
        if len(fields) == 3 and fields[0].isdigit() and fields[2] == "cells":
            in_types = True
            types["total"] = (int(fields[0]), float(fields[1]))
            continue
        if len(fields) == 3 and fields[0].isdigit() and not in_types:
            modules[fields[2]] = (int(fields[0]), 0.0 if fields[1] == "-" else float(fields[1]))
        elif len(fields) == 3 and fields[0].isdigit() and in_types:
            area = float(fields[1]) if fields[1] != "-" else 0.0
            types[fields[2]] = (int(fields[0]), area)
        elif in_types and "Chip area" in line:
            break
    return modules, types


def split_types(types):
    macros = {name: count for name, (count, _) in types.items() if name.startswith("fake")}
    flops = sum(count for name, (count, _) in types.items() if name.startswith("DFF"))
    cells = sum(count for name, (count, _) in types.items()
                if name.endswith("_ASAP7_75t_R"))
    area = sum(area for name, (_, area) in types.items() if name.endswith("_ASAP7_75t_R"))
    return cells, flops, area, macros


def read_keys(path):
    values = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) == 2:
                values[fields[0]] = fields[1]
    return values


def synth_report(build):
    slice_modules, slice_types = read_hierarchy(build / "slice" / "stat.txt")
    _, regs_types = read_hierarchy(build / "regs" / "stat.txt")
    _, top_types = read_hierarchy(build / "top" / "stat.txt")

    slice_cells, slice_flops, slice_area, slice_macros = split_types(slice_types)
    regs_cells, regs_flops, regs_area, _ = split_types(regs_types)
    top_cells, top_flops, top_area, _ = split_types(top_types)

    print("Standard cells and macros (slow corner libraries, RVT)")
    print(f"{'block':<28}{'instances':>10}{'cells':>12}{'flops':>10}{'cell area um2':>16}")
    rows = [
        ("shn_llc_slice", SLICES, slice_cells, slice_flops, slice_area),
        ("shn_llc_regs", 1, regs_cells, regs_flops, regs_area),
        ("shn_llc top level", 1, top_cells, top_flops, top_area),
    ]
    total_cells = total_flops = 0
    total_area = 0.0
    for name, count, cells, flops, area in rows:
        print(f"{name:<28}{count:>10}{cells:>12}{flops:>10}{area:>16.1f}")
        total_cells += count * cells
        total_flops += count * flops
        total_area += count * area
    print(f"{'shn_llc total':<28}{'':>10}{total_cells:>12}{total_flops:>10}{total_area:>16.1f}")
    print()

    print("Macros per slice and in the full build")
    for name, count in sorted(slice_macros.items()):
        print(f"{name:<28}{count:>10}{count * SLICES:>12}")
    print(f"{'all macros':<28}{sum(slice_macros.values()):>10}"
          f"{sum(slice_macros.values()) * SLICES:>12}")
    print()

    print("Slice cells by unit (including macros)")
    for name, (count, area) in sorted(slice_modules.items()):
        match = re.search(r"\$shn_llc_slice\.(u_\w+)$", name)
        if match:
            print(f"{match.group(1):<28}{count:>12}{area:>16.1f}")
    print()

    failed = not (slice_types and regs_types and top_types)
    print("Netlist check (undriven, multiply driven, unmapped)")
    for block in ("slice", "regs", "top"):
        check = build / block / "check.txt"
        found = re.search(r"Found and reported (\d+) problems", check.read_text()) \
            if check.exists() else None
        problems = int(found.group(1)) if found else -1
        failed |= problems != 0
        print(f"{block:<10} {'not run' if problems < 0 else f'{problems} problems'}")
    print()

    print("Setup timing at 400 MHz, slow corner, data pins (ps)")
    for block in ("slice", "regs"):
        keys = read_keys(build / block / "summary.txt")
        failed |= float(keys.get("worst_slack_ps", "-1")) < 0
        print(f"{block:<10} worst slack {keys.get('worst_slack_ps', 'n/a'):>10}"
              f"   TNS {keys.get('tns_ps', 'n/a'):>12}"
              f"   failing endpoints {keys.get('failing_endpoints_in_top_1000', 'n/a')}")
    print()
    for block in ("slice", "regs"):
        paths = build / block / "paths.txt"
        if paths.exists():
            print(f"Worst endpoints of {block}")
            print("\n".join(paths.read_text().splitlines()[:16]))
            print()
    print("make synth: " + ("FAIL" if failed else "pass"))
    return 1 if failed else 0


def shorten(value):
    try:
        return f"{float(value):.1f}" if "." in value else value
    except ValueError:
        return value


def pnr_report(build, tops):
    keys = ["std_cells", "macros", "unrouted_nets", "drc_violations",
            "setup_ws_WC", "hold_ws_WC", "setup_ws_BC", "hold_ws_BC"]
    print(f"{'module':<20}" + "".join(f"{key:>15}" for key in keys) + f"{'result':>8}")
    failed = False
    for top in tops:
        values = read_keys(build / top / "reports" / "asap7" / top / "base" / "signoff.txt")
        passed = bool(values) and values.get("unrouted_nets") == "0" \
            and values.get("drc_violations") == "0" \
            and all(float(values.get(key, "-1")) >= 0 for key in keys[4:])
        failed |= not passed
        print(f"{top:<20}" + "".join(f"{shorten(values.get(key, 'n/a')):>15}" for key in keys)
              + f"{'pass' if passed else 'FAIL':>8}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pnr", action="store_true")
    parser.add_argument("build", type=pathlib.Path)
    parser.add_argument("tops", nargs="*")
    args = parser.parse_args()
    if args.pnr:
        return pnr_report(args.build, args.tops)
    return synth_report(args.build)


if __name__ == "__main__":
    sys.exit(main())
