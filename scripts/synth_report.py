#!/usr/bin/env python3
"""Summary table of make synth runs: cells, flops, macros, area and WC timing per run folder,
before and after the buffering of make timing-buffered."""
import re
import sys
from pathlib import Path


def hierarchy_stats(path):
    text = path.read_text()
    start = text.find("=== design hierarchy ===")
    if start < 0:
        # A flat netlist has the top module's section only
        start = text.rfind("=== ")
    section = text[start:]
    cells = re.search(r"^\s*(\d+)\s+\S+\s+cells$", section, re.M)
    area = re.search(r"Chip area for (?:top )?module '\\\\?(\S+)': ([\d.]+)", section)
    if not cells or not area:
        raise ValueError(f"{path}: no cell count or chip area")
    flops = macros = 0
    macro_area = 0.0
    for count, cell_area, name in re.findall(r"^\s*(\d+)\s+([\d.Ee+-]+)\s+(\S+)$", section, re.M):
        if re.match(r"(DFF|SDF|ASYNC_DFF|DHL|DLL)", name):
            flops += int(count)
        elif name.startswith(("fakeram", "fakeregfile")):
            macros += int(count)
            macro_area += float(cell_area)
    return int(cells.group(1)), flops, macros, macro_area, float(area.group(2))


def timing(path):
    text = path.read_text()
    tns = re.search(r"^tns max (\S+)", text, re.M)
    wns = re.search(r"^wns max (\S+)", text, re.M)
    worst = re.search(r"^worst slack max (\S+)", text, re.M)
    if not (tns and wns and worst):
        raise ValueError(f"{path}: no tns, wns or worst slack line")
    block = text.split("worst path", 1)[1].split("worst register path", 1)[0] if "worst path" in text else ""
    start = re.search(r"^Startpoint: (\S+)", block, re.M)
    end = re.search(r"^Endpoint: (\S+)", block, re.M)
    path_text = f"{start.group(1)} to {end.group(1)}" if start and end else "no path"
    if "worst register path" not in text:
        raise ValueError(f"{path}: no register path section")
    block = text.split("worst register path", 1)[1].split("failing paths", 1)[0]
    slack = re.search(r"^\s*(-?[\d.]+)\s+slack", block, re.M)
    register = float(slack.group(1)) if slack else float("nan")
    return float(tns.group(1)), float(wns.group(1)), float(worst.group(1)), register, path_text


def main(folders):
    rows = []
    failed = 0
    for folder in map(Path, folders):
        stats = list(folder.glob("reports/asap7/*/base/synth_stat.txt"))
        report = folder / "timing_wc.rpt"
        try:
            if len(stats) != 1 or not report.exists():
                raise ValueError(f"{folder}: no synth_stat.txt or timing_wc.rpt")
            buffered = folder / "timing_buffered.rpt"
            after = timing(buffered)[2:4] if buffered.exists() else (float("nan"), float("nan"))
            rows.append((folder.name, *hierarchy_stats(stats[0]), *timing(report), *after))
        except ValueError as error:
            print(error)
            failed += 1
    print(f"{'run':20} {'cells':>9} {'flops':>8} {'macros':>6} {'macro um2':>10} {'area um2':>10} "
          f"{'WNS ps':>8} {'TNS ps':>10} {'worst ps':>8} {'reg ps':>8} {'buf ps':>8} {'buf reg':>8}  worst path")
    for run, cells, flops, macros, macro_area, area, tns, wns, worst, register, path_text, \
            buffered, buffered_register in rows:
        print(f"{run:20} {cells:9,} {flops:8,} {macros:6} {macro_area:10,.0f} {area:10,.0f} "
              f"{wns:8.1f} {tns:10.1f} {worst:8.1f} {register:8.1f} {buffered:8.1f} "
              f"{buffered_register:8.1f}  {path_text}")
    return 1 if failed or not rows else 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
