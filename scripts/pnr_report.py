#!/usr/bin/env python3
"""Print the sign-off figures of every layout run under build/pnr."""
import argparse
import filecmp
import os
import pathlib
import re
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
CORNERS = ["WC", "BC"]
CHECKS = ["setup", "hold"]
COUNTS = ["cells", "macros", "nets", "routed", "unrouted", "drc"]
AREAS = ["area", "core_area", "utilisation"]
FINAL_LINE = re.compile(
    r"^(?:(?P<count>cells|macros|nets|routed|unrouted|drc) (?P<count_value>\d+)"
    r"|(?P<area>area|core_area|utilisation) (?P<area_value>-?[0-9.]+)"
    r"|clock (?P<clock>\S+) (?P<period>[0-9.]+)"
    r"|slack (?P<corner>\S+) (?P<check>setup|hold) (?P<slack>-?[0-9.]+) (?P<start>\S+) (?P<end>\S+)"
    r"|(?P<kind>crossing|crossing_data) (?P<cross_corner>\S+) (?P<from>\S+) (?P<to>\S+)"
    r" (?P<cross_slack>-?[0-9.]+) (?P<cross_start>\S+) (?P<cross_end>\S+)"
    r"|pointer (?P<pointer_corner>\S+) (?P<launch>\S+) (?P<capture>\S+) (?P<skew>-?[0-9.]+)"
    r" (?P<limit>[0-9.]+) (?P<bits>\d+) (?P<spread>-?[0-9.]+)"
    r"|(?P<done>done))$")
CORE_CLOCK = "core_clk"
# runs of a whole build, synthesized by the flow itself
WHOLE_DESIGNS = ["dzh_t2t_large", "dzh_t2t_small"]
KINDS = ["crossing", "crossing_data"]
STAGE_LINE = re.compile(r"^(\S+)\s+(\d+)\s+(\d+)(?:\s+\S+)?$")
YOSYS_LINE = re.compile(r"^Elapsed time: (?:(\d+):)?(\d+):([0-9.]+)\[h:\]min:sec\..*Peak memory: (\d+)KB\.$")


class ReportError(Exception):
    pass


def read_final(path):
    if not path.exists():
        raise ReportError(f"missing {os.path.relpath(path, ROOT)}")
    figures = {"clocks": [], "slack": {}, "crossing": {}, "pointer": {}}
    lines = path.read_text().splitlines()
    for number, line in enumerate(lines, 1):
        match = FINAL_LINE.match(line)
        if not match:
            raise ReportError(f"{path.name}:{number}: unparsed line: {line}")
        if match["count"]:
            figures[match["count"]] = int(match["count_value"])
        elif match["area"]:
            figures[match["area"]] = float(match["area_value"])
        elif match["clock"]:
            figures["clocks"].append((match["clock"], float(match["period"])))
        elif match["corner"]:
            figures["slack"][(match["corner"], match["check"])] = (
                float(match["slack"]), match["start"], match["end"])
        elif match["kind"]:
            figures["crossing"][(match["cross_corner"], match["kind"], match["from"], match["to"])] = (
                float(match["cross_slack"]), match["cross_start"], match["cross_end"])
        elif match["pointer_corner"]:
            figures["pointer"][(match["pointer_corner"], match["launch"], match["capture"])] = (
                float(match["skew"]), float(match["limit"]), int(match["bits"]),
                float(match["spread"]))
    if not lines or lines[-1] != "done":
        raise ReportError(f"{path.name} is incomplete")
    missing = [key for key in COUNTS + AREAS if key not in figures]
    missing += [f"{corner} {check}" for corner in CORNERS for check in CHECKS
                if (corner, check) not in figures["slack"]]
    if not figures["clocks"]:
        missing.append("clocks")

    # each receive clock has its crossings both ways and the skew of both pointers at every corner
    for clock, _ in figures["clocks"]:
        if clock == CORE_CLOCK:
            continue
        for corner in CORNERS:
            for pair in ((clock, CORE_CLOCK), (CORE_CLOCK, clock)):
                missing += [f"{corner} {kind} {' to '.join(pair)}" for kind in KINDS
                            if (corner, kind) + pair not in figures["crossing"]]
                if (corner,) + pair not in figures["pointer"]:
                    missing.append(f"{corner} pointer skew {' to '.join(pair)}")
    if missing:
        raise ReportError(f"{path.name} lacks {', '.join(missing)}")
    return figures


def read_logs(log_dir):
    """Sum the run time over the stage logs and take the largest peak memory."""
    logs = sorted(log_dir.glob("*.log"))
    if not logs:
        raise ReportError(f"no logs in {os.path.relpath(log_dir, ROOT)}")
    unfinished = [log.name for log in logs if log.name.endswith(".tmp.log")]
    if unfinished:
        raise ReportError(f"run not finished ({', '.join(unfinished)})")
    if not any(log.name.startswith("6_report") for log in logs):
        raise ReportError("no final report log")
    seconds = 0.0
    memory_mb = 0.0
    for log in logs:
        lines = log.read_text(errors="replace").splitlines()
        last = lines[-1].strip() if lines else ""
        stage = STAGE_LINE.match(last)
        yosys = YOSYS_LINE.match(last)
        if stage and stage[1] == log.stem:
            seconds += int(stage[2])
            memory_mb = max(memory_mb, int(stage[3]))
        elif yosys:
            seconds += int(yosys[1] or 0) * 3600 + int(yosys[2]) * 60 + float(yosys[3])
            memory_mb = max(memory_mb, int(yosys[4]) / 1024)
        else:
            raise ReportError(f"{log.name}: no run time on its last line")
    return seconds, memory_mb


def unit_table(name, figures, seconds, memory_mb):
    rows = [
        ("Cells", f"{figures['cells']:,}"),
        ("Macros", f"{figures['macros']}"),
        ("Area (um^2)", f"{figures['area']:,.1f}"),
        ("Utilisation (%)", f"{figures['utilisation']:.1f}"),
        ("Routed nets", f"{figures['routed']:,} of {figures['nets']:,}"),
        ("Unrouted nets", f"{figures['unrouted']}"),
        ("DRC violations", f"{figures['drc']}"),
    ]
    for corner in CORNERS:
        for check in CHECKS:
            slack, start, end = figures["slack"][(corner, check)]
            rows.append((f"{corner} {check} slack (ps)", f"{slack:.1f} (`{start}` to `{end}`)"))
    def order(item):
        corner, *rest = item[0]
        return (CORNERS.index(corner) if corner in CORNERS else len(CORNERS), *rest)

    for (corner, kind, launch, capture), (slack, start, end) in sorted(figures["crossing"].items(),
                                                                       key=order):
        paths = "every path" if kind == "crossing" else "data paths"
        rows.append((f"{corner} {launch} to {capture} slack, {paths} (ps)",
                     f"{slack:.1f} (`{start}` to `{end}`)"))
    for (corner, launch, capture), (skew, limit, bits, spread) in sorted(
            figures["pointer"].items(), key=order):
        rows.append((f"{corner} {launch} to {capture} pointer skew (ps)",
                     f"{skew:.1f} over {bits} bits with {spread:.1f} of {capture} latency "
                     f"spread, limit {limit:.1f}"))
    clocks = ", ".join(f"{clock} {period:.1f} ps" for clock, period in figures["clocks"])
    rows.append(("Clocks", clocks))
    rows.append(("Run time (min)", f"{seconds / 60:.1f}"))
    rows.append(("Peak memory (MB)", f"{memory_mb:,.0f}"))
    lines = [f"## {name}", "", "| Measure | Value |", "|---|---|"]
    lines += [f"| {label} | {value} |" for label, value in rows]
    return "\n".join(lines)


def failures(figures, period_ps):
    found = []
    if figures["unrouted"]:
        found.append(f"{figures['unrouted']} unrouted nets")
    if figures["drc"]:
        found.append(f"{figures['drc']} DRC violations")
    for (corner, check), (slack, _, _) in figures["slack"].items():
        if slack < 0:
            found.append(f"{check} slack {slack:.1f} ps at {corner}")
    for (corner, kind, launch, capture), (slack, _, _) in figures["crossing"].items():
        if slack < 0:
            found.append(f"{kind} slack {slack:.1f} ps from {launch} to {capture} at {corner}")
    for (corner, launch, capture), (skew, limit, _, _) in figures["pointer"].items():
        if skew > limit:
            found.append(f"pointer skew {skew:.1f} ps from {launch} to {capture} at {corner}")
    for clock, period in figures["clocks"]:
        if abs(period - period_ps) > 0.05:
            found.append(f"clock {clock} at {period} ps")
    if CORE_CLOCK not in [clock for clock, _ in figures["clocks"]]:
        found.append(f"no {CORE_CLOCK}")
    return found


def check_current(report, results_dir):
    """Fail on a final report that an unfinished later run of the same design left behind."""
    stages = [path for path in results_dir.glob("[1-5]_*") if path.is_file()]
    newer = [path.name for path in stages if path.stat().st_mtime > report.stat().st_mtime]
    if newer:
        raise ReportError(f"{report.name} is older than {', '.join(sorted(newer)[:3])}, "
                          "so the last run did not finish")


def check_netlist(design, report, results_dir):
    """Fail on a layout of a unit or block whose netlist has changed since."""
    if design in WHOLE_DESIGNS:
        return
    if design.startswith("dzh_t2t_small_"):
        netlist = ROOT / "build" / "syn-small" / design.replace("_small_", "_", 1) / "netlist.v"
    else:
        netlist = ROOT / "build" / "syn" / design / "netlist.v"
    where = os.path.relpath(netlist, ROOT)
    if not netlist.exists():
        raise ReportError(f"no {where}")
    copy = results_dir / "1_2_yosys.v"
    if (netlist.stat().st_mtime >= report.stat().st_mtime or not copy.exists()
            or not filecmp.cmp(copy, netlist, shallow=False)):
        raise ReportError(f"laid out from another netlist than the present {where}")


def read_run(pnr_dir, design, variant="base"):
    """Figures, run time and peak memory of one finished run; raise ReportError otherwise."""
    log_dir = pnr_dir / "logs" / "asap7" / design / variant
    report = pnr_dir / "reports" / "asap7" / design / variant / "6_dzh_final.rpt"
    results_dir = pnr_dir / "results" / "asap7" / design / variant
    figures = read_final(report)
    check_current(report, results_dir)
    check_netlist(design, report, results_dir)
    seconds, memory_mb = read_logs(log_dir)
    return figures, seconds, memory_mb


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("designs", nargs="*", help="design names under build/pnr (default: all)")
    parser.add_argument("--pnr-dir", default="build/pnr")
    parser.add_argument("--period", type=float, default=3103.0, help="clock period in ps")
    args = parser.parse_args()

    pnr_dir = (ROOT / args.pnr_dir).resolve()
    runs = sorted(path for path in pnr_dir.glob("logs/asap7/*/*") if path.is_dir())
    if args.designs:
        # a named design without a run is reported as such, in the order given
        found = {}
        for run in runs:
            found.setdefault(run.parent.name, []).append(run)
        runs = [run for design in dict.fromkeys(args.designs)
                for run in found.get(design, [design])]
    if not runs:
        print(f"no layout run under {os.path.relpath(pnr_dir, ROOT)}")
        return 2

    summary = []
    broken = failing = 0
    for run in runs:
        if isinstance(run, str):
            print(f"## {run}\n\nnot laid out: no run under {os.path.relpath(pnr_dir, ROOT)}\n")
            summary.append((run, "not laid out"))
            broken += 1
            continue
        design, variant = run.parent.name, run.name
        name = design if variant == "base" else f"{design} ({variant})"
        try:
            figures, seconds, memory_mb = read_run(pnr_dir, design, variant)
        except (ReportError, OSError) as error:
            print(f"## {name}\n\nnot reported: {error}\n")
            summary.append((name, f"not reported: {error}"))
            broken += 1
            continue
        print(unit_table(name, figures, seconds, memory_mb))
        found = failures(figures, args.period)
        print("\nSign-off: " + ("; ".join(found) if found else "met") + "\n")
        summary.append((name, "; ".join(found) if found else "met"))
        failing += bool(found)

    if len(summary) > 1:
        print("## Summary\n\n| Design | Sign-off |\n|---|---|")
        print("\n".join(f"| {name} | {status} |" for name, status in summary))
        met = sum(status == "met" for _, status in summary)
        print(f"\n{met} of {len(summary)} runs meet sign-off, {failing} miss it and {broken} "
              "have no figures.")
    if broken:
        return 2
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
