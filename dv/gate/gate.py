#!/usr/bin/env python3
"""Simulate the synthesized netlist of the small build: main_path in Verilator, reset from X in Icarus."""
import argparse
import os
import pathlib
import re
import resource
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
GATE = ROOT / "dv" / "gate"
SYN_DIR = ROOT / "build" / "syn-small"
FAST_DIR = ROOT / "build" / "syn-small-fast"
OUT = ROOT / "build" / "gate"
NETLIST = OUT / "dzh_t2t_small.v"
ASSIGN_NETLIST = OUT / "dzh_t2t_small_assign.v"
REG_NETLIST = OUT / "dzh_t2t_small_reg.v"
SEQ_LIB = "asap7sc7p5t_SEQ_RVT_TT_220101.v"
CELL = re.compile(r"^  ([A-Za-z0-9_]+) \S+ +\($", re.M)

sys.path.insert(0, str(GATE))
sys.path.insert(0, str(ROOT / "scripts"))
sys.path.insert(0, str(ROOT / "syn"))
import cell_models  # noqa: E402
import run_tests  # noqa: E402
import synth  # noqa: E402


class MemoryWatch:
    """Sum the resident memory of a process session, keep the peak and kill it above a limit."""

    def __init__(self, limit_gb):
        self.limit = limit_gb * 1e9
        self.peak = 0
        self.killed = False
        self.timeout = None
        self.session = None
        self.done = threading.Event()
        self.page = os.sysconf("SC_PAGE_SIZE")

    def resident(self):
        total = 0
        for entry in os.listdir("/proc"):
            if not entry.isdigit():
                continue
            try:
                with open(f"/proc/{entry}/stat") as handle:
                    fields = handle.read().rsplit(")", 1)[1].split()
                if int(fields[3]) != self.session:
                    continue
                with open(f"/proc/{entry}/statm") as handle:
                    total += int(handle.read().split()[1]) * self.page
            except (OSError, IndexError, ValueError):
                continue
        return total

    def watch(self):
        while not self.done.wait(1.0):
            total = self.resident()
            self.peak = max(self.peak, total)
            if total > self.limit and not self.killed:
                self.killed = True
                os.killpg(self.session, signal.SIGKILL)

    def run(self, command, timeout=None, echo=None, **options):
        """Run a command in its own session; return its exit code, or "timeout".

        With echo, a list, the output goes to stdout and its lines are kept in the list.
        """
        if echo is not None:
            options.update(stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
        process = subprocess.Popen(command, start_new_session=True, **options)
        self.session = process.pid
        self.done.clear()
        watcher = threading.Thread(target=self.watch, daemon=True)
        watcher.start()
        reader = None
        if echo is not None:
            reader = threading.Thread(target=copy_lines, args=(process.stdout, echo), daemon=True)
            reader.start()
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            self.timeout = timeout
            code = "timeout"
        if reader:
            reader.join()
        self.done.set()
        watcher.join()
        return code

    def summary(self):
        text = f"peak {self.peak / 1e9:.2f} GB"
        if self.killed:
            text += f", stopped above the limit of {self.limit / 1e9:.1f} GB"
        if self.timeout:
            text += f", stopped after the limit of {self.timeout} s"
        return text


def copy_lines(stream, lines):
    for line in stream:
        sys.stdout.write(line)
        sys.stdout.flush()
        lines.append(line.rstrip("\n"))


def flop_model():
    stdcell = pathlib.Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "verilog" / "stdcell"
    return stdcell / SEQ_LIB


def synthesize(jobs, abc, instances, limit):
    command = [sys.executable, str(ROOT / "syn" / "synth.py"), "--build", "small", "--abc", abc,
               "--jobs", str(jobs)]
    for name in instances:
        command += ["--instance", name]
    watch = MemoryWatch(limit)
    lines = []
    start = time.time()
    code = watch.run(command, echo=lines, cwd=ROOT, env=dict(os.environ, TMPDIR="/tmp"))
    print(f"synthesis: {time.time() - start:.0f} s ({watch.summary()})", flush=True)

    # synth.py exits with 1 when a path misses the clock, which does not stop a functional run.
    # Python also exits with 1 on an exception, so the report line must be there as well.
    report = [line.split()[1] for line in lines if re.fullmatch(r"wrote \S+\.md", line)]
    if code == 1 and not watch.killed and report and (ROOT / report[-1]).exists():
        print(f"synthesis: paths miss the clock, see {report[-1]}", flush=True)
    elif code != 0 or watch.killed:
        raise SystemExit("synthesis of the small build did not complete")


def assemble(abc):
    home = SYN_DIR if abc == "speed" else FAST_DIR
    top = home if (home / "dzh_t2t" / "netlist.v").exists() else FAST_DIR
    units = (top / "dzh_t2t" / "units.txt").read_text().split()[1::2]
    parts = [top / "dzh_t2t" / "netlist.v"]
    fast = []

    # an instance without a netlist of the speed script takes its fast mapping
    for name in units:
        part = home / name / "netlist.v"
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


def release_ties(source, target):
    """Copy a joined netlist with every output bit that a unit ties low driven by z instead.

    Each unit drives the slices of a shared bus (csr.rdata, for one) that belong to other units
    from its tie-low cell. Verilator keeps only one of several drivers of a net, and wor does not
    change that, but it resolves z drivers, and a net with no other driver reads 0.
    """
    released = 0
    module = []
    with open(source) as reader, open(target, "w") as writer:
        for line in reader:
            module.append(line)
            if line.startswith("endmodule"):
                released += release_module(module, writer)
                module = []
        writer.writelines(module)
    return released


def release_module(lines, writer):
    widths = {}
    outputs = set()
    ties = set()
    for number, line in enumerate(lines):
        match = synth.DECLARATION.match(line)
        if match:
            high, low, name = match.groups()
            widths[name] = (high, low) if high is not None else (None, None)
            if line.split()[0] == "output":
                outputs.add(name)
        elif line.lstrip().startswith("TIELOx1_ASAP7_75t_R"):
            ties.add(synth.TIE_PIN.match(lines[number + 1]).group(1))
    released = 0
    for line in lines:
        match = synth.ASSIGN.match(line)
        if not match or not ties:
            writer.write(line)
            continue
        left = synth.expand(match.group(1), widths)
        right = synth.expand(match.group(2), widths)
        if len(left) != len(right):
            raise ValueError(f"assign of {len(left)} bits from {len(right)}: {line.strip()}")
        if not any(bit.split(" [")[0] in outputs and value in ties for bit, value in zip(left, right)):
            writer.write(line)
            continue
        for bit, value in zip(left, right):
            if bit.split(" [")[0] in outputs and value in ties:
                value = "1'bz"
                released += 1
            writer.write(f"  assign {bit} = {value} ;\n")
    return released


def flatten():
    """Write the netlist with its cells as assigns, for Icarus, and with its flops as registers
    too, for Verilator, after checking the cell functions against the platform's models."""
    library = cell_models.library()
    used = cell_models.write_models([NETLIST], OUT / "dzh_asap7_cells.v")
    if not cell_models.check(OUT / "dzh_asap7_cells.v", used):
        raise SystemExit("the Liberty functions differ from the platform's cell models")
    cells = {name: library[name] for name in used}
    replaced = cell_models.inline(NETLIST, ASSIGN_NETLIST, cells)
    print(f"netlist {ASSIGN_NETLIST.relative_to(ROOT)}: {replaced:,} cells of {len(used)} kinds "
          "written as assigns", flush=True)
    # Verilator's inlining of the 124,844 flop instances had not finished after 20 minutes
    released = release_ties(NETLIST, OUT / "dzh_t2t_small_released.v")
    print(f"{released:,} tied output bits released to z for Verilator", flush=True)
    replaced = cell_models.inline(OUT / "dzh_t2t_small_released.v", REG_NETLIST, cells, flops=True)
    print(f"netlist {REG_NETLIST.relative_to(ROOT)}: {replaced:,} cells and flops written as "
          "assigns and registers", flush=True)


def run_verilator(jobs, timeout, limit):
    """Build and run gate_main_path as make test would, but compile the model at -O0."""
    test = run_tests.read_lists([GATE / "gate.tests"])[0]
    obj = OUT / "tests" / test.key()
    obj.mkdir(parents=True, exist_ok=True)
    run_dir = OUT / "tests" / "run" / test.name
    run_dir.mkdir(parents=True, exist_ok=True)
    build_log = obj / "build.log"
    sim_log = run_dir / "sim.log"
    command = ["verilator", "+define+DZH_BUILD_SMALL", *run_tests.VERILATOR_FLAGS, "--Mdir", str(obj),
               "--top-module", test.top, "-o", "sim", "-f", test.flist]
    environment = dict(os.environ)
    environment.pop("MAKEFLAGS", None)
    environment.pop("MFLAGS", None)
    if shutil.which("ccache"):
        environment.update(OBJCACHE="ccache", CCACHE_BASEDIR=str(ROOT), CCACHE_NOHASHDIR="1")
        environment.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    verilate_watch = MemoryWatch(limit)
    compile_watch = MemoryWatch(limit)
    run_watch = MemoryWatch(limit)
    start = time.time()
    with open(build_log, "w") as handle:
        code = verilate_watch.run(command, timeout=timeout, cwd=ROOT, stdout=handle,
                                  stderr=subprocess.STDOUT)
        verilated = time.time()
        if code == 0 and not verilate_watch.killed:
            # at -O1 gcc takes about 40 s for each of the model's 300 files, at -O0 a few seconds
            make = ["make", f"-j{jobs}", "-C", str(obj), "-f", f"V{test.top}.mk",
                    "OPT_FAST=-O0", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0", "default"]
            code = compile_watch.run(make, timeout=timeout, cwd=ROOT, env=environment,
                                     stdout=handle, stderr=subprocess.STDOUT)
    compiled = time.time()
    passed = False
    log = build_log
    if code == 0 and not compile_watch.killed and (obj / "sim").exists():
        log = sim_log
        plusargs = [word.replace("$ROOT", str(ROOT)) for word in test.plusargs]
        with open(sim_log, "w") as handle:
            code = run_watch.run([str(obj / "sim"), "+verilator+rand+reset+2", "+verilator+seed+1",
                                  f"+root={ROOT}", f"+out={run_dir}", *plusargs], timeout=timeout,
                                 cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
        text = sim_log.read_text(errors="replace")
        passed = (code == 0 and not run_watch.killed and "TEST PASSED" in text
                  and not run_tests.BAD.search(text))
    print(f"verilator: verilate {verilated - start:.0f} s ({verilate_watch.summary()}), "
          f"compile {compiled - verilated:.0f} s ({compile_watch.summary()}), "
          f"run {time.time() - compiled:.0f} s ({run_watch.summary()}), "
          f"{test.name} {'passed' if passed else 'FAILED, see ' + str(log.relative_to(ROOT))}",
          flush=True)
    return passed


def run_icarus(timeout, limit):
    sources = [GATE / "dzh_gate_reset_tb.sv", ASSIGN_NETLIST, *sorted(GATE.glob("fakeram7_*.v")),
               flop_model()]
    image = OUT / "reset.vvp"
    log = OUT / "reset.log"
    compile_watch = MemoryWatch(limit)
    run_watch = MemoryWatch(limit)
    start = time.time()
    with open(log, "w") as handle:
        code = compile_watch.run(["iverilog", "-g2012", "-s", "dzh_gate_reset_tb", "-o", str(image),
                                  *map(str, sources)], timeout=timeout, cwd=ROOT, stdout=handle,
                                 stderr=subprocess.STDOUT)
        compiled = time.time()
        if code == 0 and not compile_watch.killed:
            code = run_watch.run(["vvp", "-n", str(image)], timeout=timeout, cwd=ROOT, stdout=handle,
                                 stderr=subprocess.STDOUT)
            if code == "timeout":
                handle.write("TIMEOUT\n")
    text = log.read_text(errors="replace")
    passed = (code == 0 and not run_watch.killed and "TEST PASSED" in text
              and "TEST FAILED" not in text)
    print(f"icarus: compile {compiled - start:.0f} s ({compile_watch.summary()}), "
          f"run {time.time() - compiled:.0f} s ({run_watch.summary()}), "
          f"{'passed' if passed else 'FAILED, see ' + str(log.relative_to(ROOT))}", flush=True)
    return passed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=7200,
                        help="seconds for each simulator build or run step")
    parser.add_argument("--memory", type=float, default=9.5,
                        help="GB of resident memory at which a step is stopped")
    parser.add_argument("--only", choices=["verilator", "icarus"], help="run one simulator")
    parser.add_argument("--no-synth", action="store_true", help="use the netlists as they are")
    parser.add_argument("--abc", choices=["speed", "fast"], default="fast",
                        help="ABC script of the synthesis step")
    parser.add_argument("--instance", action="append", default=[],
                        help="synthesize only this unit instance again, by its netlist name "
                             "(repeatable), and join it to the netlists of the others as they are")
    args = parser.parse_args()

    if not args.no_synth:
        synthesize(args.jobs, args.abc, args.instance, args.memory)

    start = time.time()
    cells, units_found = assemble(args.abc)
    if units_found == 0:
        raise SystemExit("the netlist holds no unit instance")
    flatten()
    peak = resource.getrusage(resource.RUSAGE_SELF).ru_maxrss * 1024
    print(f"join, cell check and copies: {time.time() - start:.0f} s (peak {peak / 1e9:.2f} GB)",
          flush=True)

    # one simulator at a time, to stay within the memory limit
    results = {}
    if args.only in (None, "verilator"):
        results["verilator"] = run_verilator(args.jobs, args.timeout, args.memory)
    if args.only in (None, "icarus"):
        results["icarus"] = run_icarus(args.timeout, args.memory)
    for name, passed in results.items():
        print(f"{name}: {'passed' if passed else 'FAILED'}")
    return 0 if all(results.values()) else 1


if __name__ == "__main__":
    sys.exit(main())
