#!/usr/bin/env python3
"""Simulate the synthesized netlist of the small build: main_path in Verilator, reset from X in Icarus."""
import argparse
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
GATE = ROOT / "dv" / "gate"
SYN_DIR = ROOT / "build" / "syn-small"
FAST_DIR = ROOT / "build" / "syn-small-fast"
OUT = ROOT / "build" / "gate"
NETLIST = OUT / "dzh_t2t_small.v"
CELL_LIBS = ["AO", "OA", "SIMPLE", "INVBUF"]
SEQ_LIB = "asap7sc7p5t_SEQ_RVT_TT_220101.v"
CELL = re.compile(r"^  ([A-Za-z0-9_]+) \S+ +\($", re.M)


def cell_models():
    stdcell = pathlib.Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    combinational = [next(stdcell.glob(f"asap7sc7p5t_{name}_RVT_TT_*.v")) for name in CELL_LIBS]
    return combinational, stdcell / SEQ_LIB


def synthesize(jobs, abc):
    status = subprocess.run([sys.executable, str(ROOT / "syn" / "synth.py"), "--build", "small",
                             "--abc", abc, "--jobs", str(jobs)],
                            cwd=ROOT, env=dict(os.environ, TMPDIR="/tmp"))
    # a path that misses the clock does not stop a functional run
    if status.returncode not in (0, 1):
        raise SystemExit("synthesis of the small build did not complete")


def assemble():
    top = SYN_DIR if (SYN_DIR / "dzh_t2t" / "netlist.v").exists() else FAST_DIR
    units = (top / "dzh_t2t" / "units.txt").read_text().split()[1::2]
    parts = [top / "dzh_t2t" / "netlist.v"]
    fast = []
    # an instance without a netlist of the speed script takes its fast mapping
    for name in units:
        part = SYN_DIR / name / "netlist.v"
        if not part.exists():
            part = FAST_DIR / name / "netlist.v"
            fast.append(name)
        if not part.exists():
            raise SystemExit(f"no netlist of {name}")
        parts.append(part)
    if fast:
        print(f"fast ABC mapping: {', '.join(fast)}", flush=True)
    OUT.mkdir(parents=True, exist_ok=True)
    text = "".join(part.read_text() for part in parts)
    NETLIST.write_text(text)
    cells = {}
    for name in CELL.findall(text):
        cells[name] = cells.get(name, 0) + 1
    units_found = sum(count for name, count in cells.items() if name.startswith("dzh_t2t_"))
    cells = {name: count for name, count in cells.items() if not name.startswith("dzh_t2t_")}
    print(f"netlist {NETLIST.relative_to(ROOT)}: {sum(cells.values()):,} cells and macros, "
          f"{len(units)} unit instances", flush=True)
    return cells, units_found


def run_verilator(jobs, timeout):
    start = time.time()
    status = subprocess.run(
        [sys.executable, str(ROOT / "scripts" / "run_tests.py"), "--list", str(GATE / "gate.tests"),
         "--out", "build/gate/tests", "--jobs", str(jobs), "--timeout", str(timeout)], cwd=ROOT)
    print(f"verilator: {time.time() - start:.0f} s", flush=True)
    return status.returncode == 0


def run_icarus(timeout):
    combinational, sequential = cell_models()
    sources = [GATE / "dzh_gate_reset_tb.sv", NETLIST, *sorted(GATE.glob("fakeram7_*.v")),
               *combinational, sequential]
    image = OUT / "reset.vvp"
    log = OUT / "reset.log"
    start = time.time()
    with open(log, "w") as handle:
        status = subprocess.run(["iverilog", "-g2012", "-s", "dzh_gate_reset_tb", "-o", str(image),
                                 *map(str, sources)], cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        compiled = time.time()
        if status.returncode == 0:
            try:
                status = subprocess.run(["vvp", "-n", str(image)], cwd=ROOT, stdout=handle,
                                        stderr=subprocess.STDOUT, timeout=timeout)
            except subprocess.TimeoutExpired:
                handle.write("TIMEOUT\n")
    text = log.read_text(errors="replace")
    passed = status.returncode == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    print(f"icarus: compile {compiled - start:.0f} s, run {time.time() - compiled:.0f} s, "
          f"{'passed' if passed else 'FAILED, see ' + str(log.relative_to(ROOT))}", flush=True)
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=7200, help="seconds per simulation")
    parser.add_argument("--only", choices=["verilator", "icarus"], help="run one simulator")
    parser.add_argument("--no-synth", action="store_true", help="use the netlists as they are")
    parser.add_argument("--abc", choices=["speed", "fast"], default="speed",
                        help="ABC script of the synthesis step")
    args = parser.parse_args()

    if not args.no_synth:
        synthesize(args.jobs, args.abc)
    cells, units_found = assemble()
    if units_found == 0:
        raise SystemExit("the netlist holds no unit instance")

    # one simulator at a time, because each front end takes about 10 GB on this netlist
    results = {}
    if args.only in (None, "icarus"):
        results["icarus"] = run_icarus(args.timeout)
    if args.only in (None, "verilator"):
        results["verilator"] = run_verilator(args.jobs, args.timeout)
    for name, passed in results.items():
        print(f"{name}: {'passed' if passed else 'FAILED'}")
    return 0 if all(results.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
