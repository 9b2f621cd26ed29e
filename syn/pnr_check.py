#!/usr/bin/env python3
"""Sign-off figures of a finished make pnr, read from the flow's reports and logs."""

from __future__ import annotations

import argparse
import json
import re
import sys
from pathlib import Path


class Check:
    def __init__(self):
        self.failures = 0

    def result(self, ok: bool, name: str, detail: str):
        print(f"{'PASS' if ok else 'FAIL'}  {name}: {detail}")
        if not ok:
            self.failures += 1


def read_text(check: Check, path: Path) -> str | None:
    if not path.is_file():
        check.result(False, path.name, "missing")
        return None
    return path.read_text(errors="replace")


def read_metrics(check: Check, path: Path) -> dict:
    text = read_text(check, path)
    if text is None:
        return {}
    try:
        return json.loads(text)
    except json.JSONDecodeError as error:
        check.result(False, path.name, f"does not parse ({error})")
        return {}


def metric(check: Check, metrics: dict, source: Path, key: str) -> float | None:
    value = metrics.get(key)
    if not isinstance(value, (int, float)) or isinstance(value, bool):
        check.result(False, key, f"not found in {source}")
        return None
    return float(value)


# Routing
def check_route(check: Check, logs: Path):
    log_path = logs / "5_2_route.log"
    log = read_text(check, log_path)
    if log is None:
        return

    # detail_route.tcl stops with this error when design_is_routed finds an open net
    unrouted = "Design has unrouted nets" in log
    failed = re.search(r"^Command exited with non-zero status|\[ERROR", log, re.MULTILINE)
    finished = re.search(r"^Elapsed time: ", log, re.MULTILINE) is not None and not failed
    check.result(finished and not unrouted, "every net routed",
                 "unrouted nets reported" if unrouted else
                 "route step ended without error" if finished else "route step failed or ended early")

    # The last count of the detailed router is the one after its final iteration
    counts = re.findall(r"Number of violations = (\d+)", log)
    if not counts:
        check.result(False, "router DRC violations", f"no violation count in {log_path}")
    else:
        check.result(int(counts[-1]) == 0, "router DRC violations", counts[-1])

    metrics_path = logs / "5_2_route.json"
    value = metric(check, read_metrics(check, metrics_path), metrics_path,
                   "detailedroute__route__drc_errors")
    if value is not None:
        check.result(value == 0, "detailedroute__route__drc_errors", f"{value:g}")


# Timing of the final report
def check_timing(check: Check, logs: Path, corners: list[str]):
    log = read_text(check, logs / "6_report.log")
    if log is not None:
        for corner in corners:
            read = re.search(rf"^read_liberty -corner {corner} ", log, re.MULTILINE)
            check.result(read is not None, f"corner {corner}",
                         "timed in the final report" if read else "no Liberty read for it")

    # With several corners the flow reports the worst slack over all of them, so a slack of 0
    # or more here holds at every corner read above.
    metrics_path = logs / "6_report.json"
    metrics = read_metrics(check, metrics_path)
    for kind in ("setup", "hold"):
        value = metric(check, metrics, metrics_path, f"finish__timing__{kind}__ws")
        if value is not None:
            check.result(value >= 0, f"worst {kind} slack", f"{value:g} ps")


# Port delays of the constraints as the flow wrote them, one line per port bit
def port_bits(check: Check, netlist: str, design: str) -> dict[str, str]:
    module = re.search(rf"^module {re.escape(design)}\s*\(.*?\);(.*?)^endmodule", netlist,
                       re.MULTILINE | re.DOTALL)
    if module is None:
        check.result(False, "port delays", f"no module {design} in the netlist")
        return {}
    bits = {}
    for direction, msb, lsb, names in re.findall(
            r"^\s*(input|output)\s*(?:\[\s*(\d+)\s*:\s*(\d+)\s*\])?\s*([^;]+);",
            module.group(1), re.MULTILINE):
        for name in (name.strip() for name in names.split(",")):
            if msb == "":
                bits[name] = direction
            else:
                for index in range(min(int(msb), int(lsb)), max(int(msb), int(lsb)) + 1):
                    bits[f"{name}[{index}]"] = direction
    if not bits:
        check.result(False, "port delays", f"no port declarations in module {design}")
    return bits


def check_port_delays(check: Check, netlist_path: Path, sdc_path: Path, design: str):
    netlist = read_text(check, netlist_path)
    sdc = read_text(check, sdc_path)
    if netlist is None or sdc is None:
        return
    bits = port_bits(check, netlist, design)
    if not bits:
        return

    # A delay given without -min or -max is the same for both, so it does not count here.
    clocks = set(re.findall(r"^create_clock\b.*\[get_ports \{?([^}\s\]]+)\}?\]", sdc,
                            re.MULTILINE))
    delays: dict[str, set[str]] = {}
    for direction, options, targets in re.findall(
            r"^set_(input|output)_delay\s+(.*?)\[get_ports \{?([^}]*?)\}?\]\s*$", sdc,
            re.MULTILINE):
        for bound in ("min", "max"):
            if f"-{bound}" in options.split():
                for target in targets.split():
                    delays.setdefault(target, set()).add(f"{direction} -{bound}")

    missing = []
    for name, direction in sorted(bits.items()):
        if name in clocks:
            continue
        for bound in ("-min", "-max"):
            if f"{direction} {bound}" not in delays.get(name, set()):
                missing.append(f"{name} {bound}")
    timed = len(bits) - len(clocks & set(bits))
    check.result(not missing, "port delays",
                 f"{timed} port bits with -min and -max in {sdc_path.name}" if not missing else
                 f"{len(missing)} missing: " + ", ".join(missing[:12]) +
                 (" ..." if len(missing) > 12 else ""))


def main() -> int:
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", required=True)
    parser.add_argument("--work", type=Path, required=True, help="WORK_HOME of the flow run")
    parser.add_argument("--design", help="design name, fm_mlse_<build> by default")
    parser.add_argument("--platform", default="asap7")
    parser.add_argument("--corners", nargs="+", default=["WC", "BC"])
    parser.add_argument("--netlist", type=Path, help="netlist for the port list, 6_final.v by default")
    parser.add_argument("--sdc", type=Path, help="constraints as written by the flow, 6_final.sdc by default")
    args = parser.parse_args()

    design = args.design or f"fm_mlse_{args.build}"
    tail = Path(args.platform) / design / "base"
    check = Check()
    check_route(check, args.work / "logs" / tail)
    check_timing(check, args.work / "logs" / tail, args.corners)
    results = args.work / "results" / tail
    check_port_delays(check, args.netlist or results / "6_final.v", args.sdc or results / "6_final.sdc",
                      design)
    print(f"pnr-check {design}: {'passed' if check.failures == 0 else f'{check.failures} failed'}")
    return 1 if check.failures else 0


if __name__ == "__main__":
    sys.exit(main())
