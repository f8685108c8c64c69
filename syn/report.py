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


def chip_area(stat_path, fallback):
    """Cell area of a run in um2, without macros, at full precision."""
    found = re.findall(r"Chip area for (?:top )?module .*: ([\d.]+)", stat_path.read_text()) \
        if stat_path.exists() else []
    return float(found[-1]) if found else fallback


def read_keys(path):
    values = {}
    if path.exists():
        for line in path.read_text().splitlines():
            fields = line.split()
            if len(fields) == 2:
                values[fields[0]] = fields[1]
    return values


def check_problems(path):
    found = re.search(r"Found and reported (\d+) problems", path.read_text()) \
        if path.exists() else None
    return int(found.group(1)) if found else -1


def usage(path):
    """Return (seconds, GB) of a run from its /usr/bin/time line."""
    found = re.search(r"^([\d.]+) s (\d+) kB", path.read_text(), re.M) if path.exists() else None
    return (float(found.group(1)), int(found.group(2)) / 1e6) if found else (None, None)


def unit_of(pin):
    """Slice unit (or top-level block) holding a path pin."""
    parts = pin.split("/")
    units = [part for part in parts[:-1] if re.match(r"u_\w+$|g_slice\[\d+\]\.u_\w+$", part)]
    return "/".join(units) if units else "(ports)" if len(parts) == 1 else "(glue)"


def block_of(pin):
    """Sub-block of a flattened translation unit holding a path pin."""
    parts = pin.split("/")
    found = re.match(r"(u_\w+)\.", parts[0])
    return found.group(1) if found else "(ports)" if len(parts) == 1 else "(unit)"


def synth_report(build, units, tu_units):
    failed = False
    runs = [(unit, build / "unit" / unit) for unit in units]
    runs.append(("shn_llc_slice glue", build / "unit" / "shn_llc_slice"))
    blocks = [("shn_llc_regs", build / "regs"), ("shn_llc top level", build / "top")]

    print("Cells, flops, macros and area per unit of slice 0 (slow corner RVT cells, "
          "area without macros)")
    print(f"{'block':<22}{'cells':>10}{'flops':>10}{'macros':>8}{'area um2':>12}"
          f"{'map s':>9}{'peak GB':>9}{'check':>7}")
    slice_sum = [0, 0, 0, 0.0]
    macro_types = {}

    def row(name, path):
        nonlocal failed
        _, types = read_hierarchy(path / "stat.txt")
        cells, flops, area, macros = split_types(types)
        area = chip_area(path / "stat.txt", area)
        seconds, peak = usage(path / "usage.txt")
        problems = check_problems(path / "check.txt")
        failed |= not types or problems != 0
        print(f"{name:<22}{cells:>10}{flops:>10}{sum(macros.values()):>8}{area:>12.1f}"
              f"{seconds if seconds is not None else 'n/a':>9}"
              f"{f'{peak:.2f}' if peak is not None else 'n/a':>9}"
              f"{problems if problems >= 0 else 'n/a':>7}")
        return cells, flops, macros, area

    for name, path in runs:
        cells, flops, macros, area = row(name, path)
        slice_sum[0] += cells
        slice_sum[1] += flops
        slice_sum[2] += sum(macros.values())
        slice_sum[3] += area
        for macro, count in macros.items():
            macro_types[macro] = macro_types.get(macro, 0) + count
    print(f"{'shn_llc_slice':<22}{slice_sum[0]:>10}{slice_sum[1]:>10}{slice_sum[2]:>8}"
          f"{slice_sum[3]:>12.1f}")
    total = [SLICES * value for value in slice_sum]
    for name, path in blocks:
        cells, flops, macros, area = row(name, path)
        total[0] += cells
        total[1] += flops
        total[2] += sum(macros.values())
        total[3] += area
    print(f"{'shn_llc (8 slices)':<22}{total[0]:>10}{total[1]:>10}{total[2]:>8}"
          f"{total[3]:>12.1f}")
    print()

    print("Macros per slice and in the full build")
    for name, count in sorted(macro_types.items()):
        print(f"{name:<22}{count:>10}{count * SLICES:>10}")
    print()

    print("Translation units, one instance per client (slow corner RVT cells, "
          "area without macros)")
    print(f"{'block':<22}{'cells':>10}{'flops':>10}{'macros':>8}{'area um2':>12}"
          f"{'map s':>9}{'peak GB':>9}{'check':>7}")
    for unit in tu_units:
        row(unit, build / "tu" / unit)
    print()

    timed = [("slice", "shn_llc_slice"), ("llc", "shn_llc")] + \
        [(f"tu/{unit}/sta", unit) for unit in tu_units]
    print("Setup timing at 400 MHz, slow corner, data pins (ps)")
    for block, title in timed:
        keys = read_keys(build / block / "summary.txt")
        seconds, peak = usage(build / block / "usage.txt")
        failed |= not keys or float(keys.get("worst_slack_ps", "-1")) < 0
        print(f"{title:<16} worst slack {keys.get('worst_slack_ps', 'n/a'):>10}"
              f"   TNS {keys.get('tns_ps', 'n/a'):>14}"
              f"   failing endpoints {keys.get('failing_endpoints', 'n/a'):>7}"
              f"   endpoints {keys.get('endpoints', 'n/a'):>8}"
              f"   STA {seconds if seconds is not None else 'n/a'} s"
              f" {f'{peak:.2f}' if peak is not None else 'n/a'} GB")
    print()

    for block, title in timed:
        paths = build / block / "paths.txt"
        lines = paths.read_text().splitlines()[1:] if paths.exists() else []
        failed |= not lines
        where = block_of if block.startswith("tu/") else unit_of
        # Bits of one register or macro pin bus count as one path.
        print(f"Ten worst paths of {title}, one per start and end bus "
              "(slack ps, stages, start unit, end unit)")
        seen = set()
        for line in lines:
            slack, stages, start, end = line.split()[:4]
            key = (re.sub(r"\[\d+\]", "[]", start), re.sub(r"\[\d+\]", "[]", end))
            if key in seen:
                continue
            seen.add(key)
            print(f"{float(slack):>9.1f} {int(stages):>4}  {where(start):<22} {where(end):<22}"
                  f" {start} -> {end}")
            if len(seen) == 10:
                break
        print()

        pairs = {}
        for line in lines:
            slack, stages, start, end = line.split()[:4]
            if float(slack) >= 0:
                continue
            key = (where(start), where(end))
            worst, count, deepest, example = pairs.get(key, (0.0, 0, 0, ""))
            if float(slack) < worst:
                example = f"{start} -> {end}"
            pairs[key] = (min(worst, float(slack)), count + 1, max(deepest, int(stages)),
                          example)
        if pairs:
            print(f"Failing endpoints of {title} by start and end unit "
                  "(worst slack ps, endpoints, most stages)")
            for (start, end), (worst, count, deepest, example) in \
                    sorted(pairs.items(), key=lambda item: item[1][0]):
                print(f"{start:<22} {end:<22} {worst:>9.1f} {count:>7} {deepest:>5}  {example}")
            print()

    print("make synth: " + ("FAIL" if failed else "pass"))
    return 1 if failed else 0


def shorten(value):
    try:
        return f"{float(value):.1f}" if "." in value else value
    except ValueError:
        return value


def pnr_report(build, tops):
    slacks = ["setup_ws_WC", "hold_ws_WC", "setup_ws_BC", "hold_ws_BC"]
    resets = ["recovery_ws_WC", "removal_ws_WC", "recovery_ws_BC", "removal_ws_BC"]
    keys = ["std_cells", "macros", "unrouted_nets", "drc_violations"] + slacks + resets + \
        ["clock_spread_WC", "clock_spread_BC"]
    print(f"{'module':<20}" + "".join(f"{key:>16}" for key in keys)
          + f"{'wall min':>10}{'peak GB':>9}{'result':>8}")
    failed = False
    for top in tops:
        values = read_keys(build / top / "reports" / "asap7" / top / "base" / "signoff.txt")
        seconds, peak = usage(build / top / "usage.txt")
        budget = float(values.get("clock_skew_budget", "-1"))
        # a unit without registers has no sinks of its own to spread and no
        # reset pins
        if values.get("clock_sinks") == "0":
            values.update({key: "none" for key in resets + ["clock_spread_WC", "clock_spread_BC"]})
            spreads = [0.0, 0.0]
            reset_timed = True
        else:
            spreads = [float(values.get(f"clock_spread_{corner}", "inf")) for corner in ("WC", "BC")]
            reset_timed = all(float(values.get(key, "-1")) >= 0 for key in resets)
        passed = bool(values) and values.get("unrouted_nets") == "0" \
            and values.get("drc_violations") == "0" \
            and all(float(values.get(key, "-1")) >= 0 for key in slacks) and reset_timed \
            and "input_reference" in values \
            and budget >= 0 and all(spread <= budget for spread in spreads)
        failed |= not passed
        print(f"{top:<20}" + "".join(f"{shorten(values.get(key, 'n/a')):>16}" for key in keys)
              + f"{f'{seconds / 60:.0f}' if seconds is not None else 'n/a':>10}"
              + f"{f'{peak:.1f}' if peak is not None else 'n/a':>9}"
              + f"{'pass' if passed else 'FAIL':>8}")
    return 1 if failed else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--pnr", action="store_true")
    parser.add_argument("build", type=pathlib.Path)
    parser.add_argument("tops", nargs="*")
    parser.add_argument("--tu", nargs="+", default=[])
    args = parser.parse_args()
    if args.pnr:
        return pnr_report(args.build, args.tops)
    if not args.tops or not args.tu:
        parser.error("make synth needs the slice units and the translation units")
    return synth_report(args.build, args.tops, args.tu)


if __name__ == "__main__":
    sys.exit(main())
