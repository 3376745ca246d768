#!/usr/bin/env python3
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")

# SIGN-OFF REPORT LINES
LINE_FORMS = (
    (re.compile(r"^(WC|BC) (setup|hold) worst slack: (-?\d+\.\d) ps$"), "wns"),
    (re.compile(r"^(WC|BC) (setup|hold) total negative slack: (-?\d+\.\d) ps$"), "tns"),
    (re.compile(r"^signal nets: (\d+)$"), "nets"),
    (re.compile(r"^unrouted signal nets: (\d+)$"), "unrouted"),
)


def fail(message):
    print(f"pnr report: {message}", file=sys.stderr)
    sys.exit(1)


def read_signoff(path):
    if not path.is_file():
        fail(f"missing report {path}")
    figures = {}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for form, kind in LINE_FORMS:
            match = form.match(line)
            if match:
                if kind in ("wns", "tns"):
                    figures[(match[1], match[2], kind)] = float(match[3])
                else:
                    figures[kind] = int(match[1])
                break
        else:
            fail(f"{path}:{number}: unparsed line '{line}'")
    wanted = [(c, k, f) for c in CORNERS for k in CHECKS for f in ("wns", "tns")]
    for key in wanted + ["nets", "unrouted"]:
        if key not in figures:
            fail(f"{path}: no figure for {' '.join(key) if isinstance(key, tuple) else key}")
    return figures


def read_synth_cells(path):
    # The last count is the whole design, with submodules when the hierarchy is kept
    if not path.is_file():
        fail(f"missing report {path}")
    counts = re.findall(r"^\s*(\d+)\s+\S+\s+cells$", path.read_text(), re.MULTILINE)
    if not counts:
        fail(f"{path}: no cell count")
    return int(counts[-1])


def read_metric(path, name):
    if not path.is_file():
        fail(f"missing metrics {path}")
    metrics = json.loads(path.read_text())
    if name not in metrics:
        fail(f"{path}: no metric {name}")
    return metrics[name]


def main():
    if len(sys.argv) != 3:
        fail("usage: pnr_report.py REPORTS_DIR LOGS_DIR")
    reports = Path(sys.argv[1])
    logs = Path(sys.argv[2])

    synth_cells = read_synth_cells(reports / "synth_stat.txt")
    figures = read_signoff(reports / "6_pdl_signoff.rpt")
    drc = int(read_metric(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    cells = int(read_metric(logs / "6_report.json", "finish__design__instance__count__stdcell"))
    macros = int(read_metric(logs / "6_report.json", "finish__design__instance__count__macros"))
    util = float(read_metric(logs / "6_report.json", "finish__design__instance__utilization"))

    # The flow's own worst slack is the worst over the corners
    for check in CHECKS:
        flow_worst = float(read_metric(logs / "6_report.json", f"finish__timing__{check}__ws"))
        corner_worst = min(figures[(corner, check, "wns")] for corner in CORNERS)
        if abs(flow_worst - corner_worst) > 0.1:
            fail(f"{check} worst slack {flow_worst:.1f} ps in the flow, {corner_worst:.1f} ps by corner")

    # RESULTS
    rows = [
        ("cells after synthesis", synth_cells, None),
        ("standard cells after layout", cells, None),
        ("macros", macros, None),
        ("utilization", f"{100 * util:.1f} %", None),
        ("signal nets", figures["nets"], None),
        ("unrouted signal nets", figures["unrouted"], figures["unrouted"] == 0),
        ("router DRC violations", drc, drc == 0),
    ]
    for corner in CORNERS:
        for check in CHECKS:
            wns = figures[(corner, check, "wns")]
            tns = figures[(corner, check, "tns")]
            rows.append((f"{corner} {check} worst slack (ps)", f"{wns:+.1f}", wns >= 0))
            rows.append((f"{corner} {check} total negative slack (ps)", f"{tns:.1f}", tns >= 0))

    failed = 0
    for name, value, passed in rows:
        verdict = "" if passed is None else ("pass" if passed else "FAIL")
        failed += passed is False
        print(f"{name:<36} {value!s:>12}  {verdict}")
    print("PASS" if failed == 0 else f"FAIL ({failed} figures)")
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main()
