#!/usr/bin/env python3
"""Synthesize a build with Yosys and time it with OpenSTA at the slow corner."""
import argparse
import concurrent.futures
import gzip
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
SYN = ROOT / "syn"
UNITS = ["pcs_rx", "mac_rx", "parse", "feed", "book", "trig", "risk", "ord", "pcs_tx", "host", "ts"]
PERIOD_PS = 3103
CELL_LIBS = [
    "asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz",
    "asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz",
    "asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib",
]
MACRO_LIBS = [
    "fakeram7_2048x39.lib",
    "fakeram7_256x32.lib",
    "fakeram7_256x256.lib",
    "fakeram7_64x256.lib",
]
RESULT = re.compile(r"^result (\S+) (slack|start|end|depth) (.+)$")
OTHER_RESULT = re.compile(r"^result (\S+ none|tns -?[0-9.]+|receive_clock \S+|done)$")
POINTER_RESULT = re.compile(r"^result pointer:(\S+) skew (-?[0-9.]+) limit ([0-9.]+) bits (\d+)$")
CORE_CLOCK = "core_clk"


class Job:
    def __init__(self, name, unit, module, out):
        self.name = name
        self.unit = unit
        self.module = module
        self.out = out
        self.error = None
        self.cells = None
        self.area = None
        self.paths = {}
        self.crossings = []
        self.pointers = {}

    def slack(self):
        return float(self.paths["worst"]["slack"])


def library_env(build_dir, build, abc):
    lib_dir = pathlib.Path(os.environ["FLOW_HOME"]) / "platforms" / "asap7" / "lib" / "NLDM"
    local = build_dir / "lib"
    local.mkdir(parents=True, exist_ok=True)

    # abc reads plain Liberty only
    cell_libs = []
    for name in CELL_LIBS:
        target = local / name.removesuffix(".gz")
        if not target.exists():
            opener = gzip.open if name.endswith(".gz") else open
            with opener(lib_dir / name, "rb") as source, open(target, "wb") as sink:
                shutil.copyfileobj(source, sink)
        cell_libs.append(str(target))

    return {
        "SYN_CELL_LIBS": " ".join(cell_libs),
        "SYN_MACRO_LIBS": " ".join(str(lib_dir / name) for name in MACRO_LIBS),
        "SYN_DFF_LIB": cell_libs[-1],
        "SYN_PERIOD_PS": str(PERIOD_PS),
        "SYN_ABC": abc,
        "SYN_SDC": str(SYN / "constraints.sdc"),
        "SYN_FILE_LIST": str(ROOT / "rtl" / f"dzh_t2t_{build}.f"),
        "TMPDIR": "/tmp",
    }


def up_to_date(out, outputs, env):
    file_list = pathlib.Path(env["SYN_FILE_LIST"])
    names = [line.strip() for line in file_list.read_text().splitlines()]
    sources = [ROOT / name for name in names if name.endswith(".sv")]
    sources += [file_list, SYN / "synth.tcl"]
    paths = [out / name for name in outputs]
    if not all(path.exists() for path in paths):
        return False
    built = min(path.stat().st_mtime for path in paths)
    return all(path.stat().st_mtime < built for path in sources)


def synthesize(job, env, mode, units, reuse=False):
    """Run Yosys unless the netlist is newer than every source; return an error or None."""
    outputs = ["netlist.v", "stat.json"] + (["units.txt"] if mode == "top" else [])
    job.out.mkdir(parents=True, exist_ok=True)
    if reuse:
        missing = [name for name in outputs if not (job.out / name).exists()]
        return f"no {', '.join(missing)} to reuse" if missing else None
    if up_to_date(job.out, outputs, env):
        return None
    for name in outputs:
        (job.out / name).unlink(missing_ok=True)
    env = dict(env, SYN_OUT=str(job.out), SYN_MODE=mode, SYN_TOP=job.name, SYN_UNITS=units)
    status = subprocess.run(
        ["yosys", "-q", "-l", str(job.out / "yosys.log"), "-c", str(SYN / "synth.tcl")],
        cwd=ROOT, env=env, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    if status.returncode != 0 or not all((job.out / name).exists() for name in outputs):
        return f"yosys failed, see {(job.out / 'yosys.log').relative_to(ROOT)}"
    return None


def read_stat(job, exclude=()):
    stat = json.loads((job.out / "stat.json").read_text())
    top = stat["modules"]["\\" + job.name]
    boxes = sum(count for cell, count in top["num_cells_by_type"].items()
                if cell.lstrip("\\") in exclude)
    return int(top["num_cells"]) - boxes, float(top["area"])


NAME = r"(?:\\\S+|[A-Za-z_][A-Za-z0-9_$]*)"
ITEM = re.compile(rf"({NAME})\s*(?:\[(\d+)(?::(\d+))?\])?|(\d+)'b([01xz]+)")
DECLARATION = re.compile(rf"^\s*(?:input|output|inout|wire)\s*(?:\[(\d+):(\d+)\])?\s*({NAME})\s*;")
ASSIGN = re.compile(r"^\s*assign\s+(.*?)\s*=\s*(.*?)\s*;\s*$")
TIE_CELL = re.compile(rf"^\s*TIE(?:LO|HI)x1_ASAP7_75t_R\s+{NAME}\s*\(\s*$")
TIE_PIN = re.compile(rf"^\s*\.[LH]\(({NAME})\s*\)\s*$")


def expand(text, widths):
    """Bits of an assign side, most significant first."""
    text = text.strip()
    if text.startswith("{"):
        text = text[1:-1]
    bits = []
    for part in text.split(","):
        match = ITEM.fullmatch(part.strip())
        if not match:
            raise ValueError(f"cannot read '{part.strip()}'")
        name, high, low, size, value = match.groups()
        if size:
            fill = value[0] if value[0] in "xz" else "0"
            bits += [f"1'b{bit}" for bit in value.rjust(int(size), fill)]
            continue
        if high is None:
            msb, lsb = widths.get(name, (None, None))
            if msb is None:
                bits.append(name)
                continue
            high, low = msb, lsb
        low = high if low is None else low
        step = -1 if int(high) >= int(low) else 1
        bits += [f"{name} [{index}]" for index in range(int(high), int(low) + step, step)]
    return bits


def link_netlist(source, target):
    """Copy a unit netlist for a link, without its tie cells and the port bits they drive.

    A unit drives the slices of the shared buses that belong to other units from its single tie
    cell, and OpenSTA merges assigned nets, so in a link the tie nets of two units join those
    buses into one net with thousands of drivers, and the search no longer finishes. A constant
    starts no path, so the copy leaves these bits undriven.
    """
    lines = source.read_text().splitlines()
    widths = {}
    ports = set()
    for line in lines:
        match = DECLARATION.match(line)
        if match:
            high, low, name = match.groups()
            widths[name] = (high, low) if high is not None else (None, None)
            if line.split()[0] in ("input", "output", "inout"):
                ports.add(name)

    ties = set()
    kept = []
    index = 0
    while index < len(lines):
        line = lines[index]
        if TIE_CELL.match(line):
            pin = TIE_PIN.match(lines[index + 1])
            if not pin or lines[index + 2].strip() != ");":
                raise ValueError(f"{source}: unexpected tie cell at line {index + 1}")
            net = pin.group(1)
            if net.split(" [")[0] in ports:
                raise ValueError(f"{source}: tie cell drives port {net}")
            ties.add(net)
            index += 3
            continue
        kept.append(line)
        index += 1

    dropped = 0
    result = []
    for line in kept:
        match = ASSIGN.match(line)
        if not match:
            result.append(line)
            continue
        left = expand(match.group(1), widths)
        right = expand(match.group(2), widths)
        if len(left) != len(right):
            raise ValueError(f"{source}: assign of {len(left)} bits from {len(right)}")
        for bit, value in zip(left, right):
            if value in ties or value.startswith("1'b"):
                dropped += 1
            else:
                result.append(f"  assign {bit} = {value} ;")
    target.write_text("\n".join(result) + "\n")
    return dropped


def time_design(job, env, netlists, crossings=()):
    (job.out / "sta.log").unlink(missing_ok=True)
    env = dict(env, SYN_OUT=str(job.out), SYN_TOP=job.name,
               SYN_NETLISTS=" ".join(str(path) for path in netlists))
    if crossings:
        env["SYN_CROSS"] = " ".join(crossings)
    with open(job.out / "sta.log", "w") as log:
        status = subprocess.run(["sta", "-no_splash", "-exit", str(SYN / "sta.tcl")],
                                cwd=ROOT, env=env, stdout=log, stderr=subprocess.STDOUT)
    if status.returncode != 0:
        return f"sta failed, see {(job.out / 'sta.log').relative_to(ROOT)}"

    lines = (job.out / "sta.log").read_text().splitlines()
    if "result done" not in lines:
        return "timing report incomplete"
    for line in lines:
        if not line.startswith("result "):
            continue
        match = RESULT.match(line)
        pointer = POINTER_RESULT.match(line)
        if match:
            label, key, value = match.groups()
            job.paths.setdefault(label, {})[key] = value
        elif pointer:
            pair, skew, limit, bits = pointer.groups()
            job.pointers[pair] = (float(skew), float(limit), int(bits))
        elif not OTHER_RESULT.match(line):
            return f"unparsed timing line: {line}"
        elif line.startswith(("result cross:", "result crossing:", "result crossing_data:")):
            job.paths[line.split()[1]] = None

    clocks = [label for label in job.paths if label.startswith("clock:")]
    if not clocks or "worst" not in job.paths:
        return "no constrained path"
    job.crossings = [label for label in job.paths if label.startswith("cross:")]
    expected = len(crossings) * (len(crossings) - 1)
    if len([label for label in job.crossings if label.count(">") == 1]) != expected:
        return "crossing report incomplete"
    # every receive clock must have its crossings and pointer skew reported, and each crossing
    # must have a path, because the FIFO storage is read across it
    required = []
    receive_clocks = [line.split()[2] for line in lines if line.startswith("result receive_clock ")]
    other_clocks = {line.split()[1][6:] for line in lines if line.startswith("result clock:")}
    if other_clocks - {CORE_CLOCK} != set(receive_clocks):
        return "crossing report does not cover every receive clock"
    # a receive clock without paths belongs to a dzh_pcs_rx left out of a link
    for clock in (clock for clock in receive_clocks if f"clock:{clock}" in job.paths):
        for pair in (f"{clock}>{CORE_CLOCK}", f"{CORE_CLOCK}>{clock}"):
            for label in (f"crossing:{pair}", f"crossing_data:{pair}"):
                if label not in job.paths:
                    return f"no {label} result"
                if job.paths[label] is None:
                    return f"no path for {label}"
                required.append(label)
            if pair not in job.pointers:
                return f"no pointer skew for {pair}"
    if set(job.pointers) - {label.split(":", 1)[1] for label in required}:
        return "pointer skew of an unknown clock pair"
    for label in ["worst"] + clocks + endpoints(job) + job.crossings + domain_labels(job):
        values = job.paths[label]
        if values is None:
            continue
        if set(values) != {"slack", "start", "end", "depth"}:
            return f"incomplete {label} result"
        try:
            float(values["slack"])
            int(values["depth"])
        except ValueError:
            return f"unparsable {label} result"
    return None


def domain_labels(job):
    return [label for label in job.paths if label.startswith(("crossing:", "crossing_data:"))]


def endpoints(job):
    return sorted((label for label in job.paths if label.startswith("endpoint:")),
                  key=lambda label: int(label.split(":")[1]))


def instance_path(job):
    return job.module.split("$", 1)[1].removeprefix("dzh_t2t.")


def run_instance(job, env, reuse):
    start = time.monotonic()
    job.error = synthesize(job, env, "unit", job.module, reuse)
    if not job.error:
        try:
            job.cells, job.area = read_stat(job)
        except (OSError, ValueError, KeyError) as error:
            job.error = f"no cell statistics ({error})"
    if not job.error:
        job.error = time_design(job, env, [job.out / "netlist.v"])
    status = job.error or f"{job.slack():.1f} ps"
    print(f"{job.name}: {status} ({time.monotonic() - start:.0f} s)", flush=True)
    return job


def run_blocks(modules, build, jobs, build_dir, env, reuse):
    """Synthesize submodules as layout blocks, each named like a unit instance after its path."""
    blocks = []
    for module in modules:
        match = re.fullmatch(r"dzh_(\w+)\$(dzh_t2t\..+)", module)
        if not match:
            print(f"not a submodule name: {module}")
            return 2
        name = re.sub(r"[^A-Za-z0-9]+", "_", match[2])
        blocks.append(Job(name, match[1], module, build_dir / name))

    with concurrent.futures.ThreadPoolExecutor(max_workers=jobs) as pool:
        list(pool.map(lambda job: run_instance(job, env, reuse), blocks))

    failing = []
    for job in blocks:
        report = build_dir / f"report_{job.name}.md"
        failing += write_report(report, build, [job.unit], [job], None)
        print(f"wrote {report.relative_to(ROOT)}")
    if any(job.error for job in blocks):
        return 2
    return 1 if failing else 0


def row(label, job):
    worst = job.paths["worst"]
    return (f"| {label} | {job.cells} | {job.area:.1f} | {job.slack():.1f} | {worst['depth']} | "
            f"`{worst['start']}` | `{worst['end']}` |")


def write_report(path, build, units, instances, top, linked=None):
    lines = [
        f"# Synthesis and timing, {build} build",
        "",
        f"Yosys with the ABC speed script onto ASAP7 RVT cells, OpenSTA at the slow corner, "
        f"clock period {PERIOD_PS} ps, ideal clocks, no wire parasitics, reset paths not timed. "
        "Each unit row gives the instance with the worst slack, timed alone with input and "
        "output delays on its ports.",
        "",
        "## Units",
        "",
        "| Unit | Cells | Area (um^2) | Worst slack (ps) | Levels | Start | End |",
        "|---|---:|---:|---:|---:|---|---|",
    ]
    failing = []
    for unit in units:
        jobs = [job for job in instances if job.unit == unit]
        broken = [job for job in jobs if job.error]
        if not jobs or broken:
            reason = broken[0].error if broken else "no instance found"
            lines.append(f"| {unit} | | | | | {reason} | |")
            continue
        worst = min(jobs, key=Job.slack)
        label = f"{unit} ({worst.name}, {len(jobs)} instances)" if len(jobs) > 1 else unit
        lines.append(row(label, worst))
        failing += [job for job in jobs if job.slack() < 0]

    if top:
        heading = "Whole design"
        if linked is not None:
            heading = (f"Top level with {', '.join(linked)} linked and the other instances "
                       "as black boxes")
        lines += ["", f"## {heading}", "",
                  "| Design | Cells | Area (um^2) | Worst slack (ps) | Levels | Start | End |",
                  "|---|---:|---:|---:|---:|---|---|"]
        if top.error:
            lines.append(f"| dzh_t2t | | | | | {top.error} | |")
        else:
            lines.append(row("dzh_t2t", top))
            if top.slack() < 0:
                failing.append(top)
            lines += ["", "| Clock | Worst slack (ps) | Levels | Start | End |",
                      "|---|---:|---:|---|---|"]
            for label, values in top.paths.items():
                if label.startswith("clock:"):
                    lines.append(f"| {label[6:]} | {float(values['slack']):.1f} | "
                                 f"{values['depth']} | `{values['start']}` | `{values['end']}` |")
            lines += ["", "| Endpoint | Slack (ps) | Levels | Start | End |",
                      "|---:|---:|---:|---|---|"]
            for label in endpoints(top):
                values = top.paths[label]
                lines.append(f"| {int(label.split(':')[1]) + 1} | {float(values['slack']):.1f} | "
                             f"{values['depth']} | `{values['start']}` | `{values['end']}` |")

    if top and not top.error and top.crossings:
        unit_of = {instance_path(job): f"dzh_{job.unit}" for job in instances}
        found = [label for label in top.crossings if top.paths[label] is not None]

        def slack(label):
            return float(top.paths[label]["slack"])

        pairs = {}
        for label in found:
            units_crossed = " to ".join(unit_of[name] for name in label[6:].split(">"))
            pairs.setdefault(units_crossed, []).append(label)

        lines += ["", "## Crossings by unit", "",
                  "| Crossing | Instance pairs | Worst slack (ps) | Levels | Start | End |",
                  "|---|---:|---:|---:|---|---|"]
        for units_crossed, labels in sorted(pairs.items(), key=lambda item: min(map(slack, item[1]))):
            values = top.paths[min(labels, key=slack)]
            lines.append(f"| {units_crossed} | {len(labels)} | {float(values['slack']):.1f} | "
                         f"{values['depth']} | `{values['start']}` | `{values['end']}` |")

        lines += ["", "## Crossings", "",
                  "| Crossing | Slack (ps) | Levels | Start | End |",
                  "|---|---:|---:|---|---|"]
        for label in found:
            values = top.paths[label]
            name = label[6:].replace(">", " to ")
            lines.append(f"| {name} | {float(values['slack']):.1f} | {values['depth']} | "
                         f"`{values['start']}` | `{values['end']}` |")
        lines += ["", f"The other {len(top.crossings) - len(found)} ordered pairs and round trips "
                  "of the linked instances have no path."]

    timed = [job for job in instances + ([top] if top else []) if not job.error]
    domains = [job for job in timed if job.pointers]
    skewed = []
    if domains:
        lines += ["", "## Clock crossings", "",
                  "Paths between core_clk and each receive clock, held to one core period of data "
                  "path delay and to half a period into a pointer synchronizer. Data paths are those "
                  "that do not end at a pointer synchronizer.", "",
                  "| Design | Crossing | Paths | Slack (ps) | Levels | Start | End |",
                  "|---|---|---|---:|---:|---|---|"]
        for job in domains:
            for label in domain_labels(job):
                kind, pair = label.split(":", 1)
                values = job.paths[label]
                if values is None:
                    continue
                lines.append(f"| {job.name} | {pair.replace('>', ' to ')} | "
                             f"{'all' if kind == 'crossing' else 'data'} | "
                             f"{float(values['slack']):.1f} | {values['depth']} | "
                             f"`{values['start']}` | `{values['end']}` |")
        lines += ["", "## Gray pointer skew", "",
                  "Latest minus earliest arrival at the first synchronizer stage over the bits of "
                  "each pointer.", "",
                  "| Design | Pointer | Bits | Skew (ps) | Limit (ps) |",
                  "|---|---|---:|---:|---:|"]
        for job in domains:
            for pair, (skew, limit, bits) in job.pointers.items():
                lines.append(f"| {job.name} | {pair.replace('>', ' to ')} | {bits} | {skew:.1f} | "
                             f"{limit:.1f} |")
                if skew > limit:
                    skewed.append(f"- {job.name}: pointer skew {skew:.1f} ps from "
                                  f"{pair.replace('>', ' to ')}, over the {limit:.1f} ps limit")

    lines += ["", "## Failing paths", ""]
    for job in failing:
        worst = job.paths["worst"]
        lines.append(f"- {job.name}: {job.slack():.1f} ps over {worst['depth']} levels "
                     f"from `{worst['start']}` to `{worst['end']}`")
    lines += skewed
    if not failing and not skewed:
        lines.append("None.")
    if skewed:
        failing += [job for job in domains if job not in failing and any(
            skew > limit for skew, limit, _ in job.pointers.values())]
    path.write_text("\n".join(lines) + "\n")
    return failing


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--unit", action="append", choices=UNITS,
                        help="synthesize one instance of this unit only (repeatable)")
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--build", choices=["large", "small"], default="large")
    parser.add_argument("--build-dir", help="defaults to build/syn, or build/syn-small for the small build")
    parser.add_argument("--instance", action="append",
                        help="synthesize and time this instance alone, by its netlist name "
                             "(repeatable, in the order given)")
    parser.add_argument("--abc", choices=["speed", "fast"], default="speed",
                        help="ABC mapping script; fast is for the gate-level netlist only")
    parser.add_argument("--reuse", action="store_true",
                        help="time the netlists as they are, without checking that they are current")
    parser.add_argument("--block", action="append",
                        help="synthesize and time a submodule alone as a layout block, by its "
                             "elaborated module name, for example "
                             "'dzh_book_bank$dzh_t2t.g_venue[0].u_book_unit.g_bank[0].u_bank' "
                             "(repeatable)")
    parser.add_argument("--link", action="store_true",
                        help="with --unit, also time the top with these instances linked under it "
                             "and every other instance left as a black box")
    args = parser.parse_args()

    default_dir = "build/syn" if args.build == "large" else f"build/syn-{args.build}"
    if args.abc == "fast":
        default_dir += "-fast"
    build_dir = ROOT / (args.build_dir or default_dir)
    env = dict(os.environ, **library_env(build_dir, args.build, args.abc))
    units = args.unit or UNITS

    if args.block:
        if args.link or args.unit or args.instance:
            print("--block takes no --unit, --instance or --link")
            return 2
        return run_blocks(args.block, args.build, args.jobs, build_dir, env, args.reuse)

    # elaborate the whole design and list the unit instances
    top = Job("dzh_t2t", None, None, build_dir / "dzh_t2t")
    patterns = " ".join(f"dzh_{unit}$dzh_t2t.*" for unit in UNITS)
    top.error = synthesize(top, env, "top", patterns, args.reuse)
    if top.error:
        print(f"dzh_t2t: {top.error}")
        write_report(build_dir / "report.md", args.build, units, [], top)
        return 2

    instances = []
    for line in (top.out / "units.txt").read_text().splitlines():
        module, name = line.split()
        unit = module.split("$")[0].removeprefix("dzh_")
        instances.append(Job(name, unit, module, build_dir / name))
    if args.instance:
        named = {job.name: job for job in instances}
        missing = [name for name in args.instance if name not in named]
        if missing:
            print(f"no instance named {', '.join(missing)}")
            return 2
        instances = [named[name] for name in args.instance]
        units = list(dict.fromkeys(job.unit for job in instances))
    elif args.unit:
        # the last instance of a unit stands for all of them
        instances = [[job for job in instances if job.unit == unit][-1] for unit in units]

    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(lambda job: run_instance(job, env, args.reuse), instances))

    linked = None
    if args.instance and not args.link:
        top = None
        report = build_dir / f"report_{'_'.join(args.instance)}.md"
    elif args.unit and not args.link:
        top = None
        report = build_dir / f"report_{'_'.join(units)}.md"
    else:
        report = build_dir / "report.md"
        names = [line.split()[1] for line in
                 (top.out / "units.txt").read_text().splitlines()]
        netlists = [top.out / "netlist.v"]
        crossings = []
        if any(job.error for job in instances):
            top.error = "not timed, a unit failed"
        else:
            try:
                cells, area = read_stat(top, exclude=names)
                top.cells = cells + sum(job.cells for job in instances)
                top.area = area + sum(job.area for job in instances)
            except (OSError, ValueError, KeyError) as error:
                top.error = f"no cell statistics ({error})"
        if args.unit or args.instance:
            # the timing of a partial link goes to its own folder
            linked = [job.name for job in instances]
            label = "_".join(args.instance or units)
            report = build_dir / f"report_link_{label}.md"
            top.out = build_dir / f"link_{label}"
            top.out.mkdir(parents=True, exist_ok=True)
        crossings = [instance_path(job) for job in instances]
        if not top.error:
            try:
                for job in instances:
                    link_netlist(job.out / "netlist.v", job.out / "netlist_link.v")
                    netlists.append(job.out / "netlist_link.v")
            except (OSError, ValueError) as error:
                top.error = f"no link netlist ({error})"
        start = time.monotonic()
        if not top.error:
            top.error = time_design(top, env, netlists, crossings)
        status = top.error or f"{top.slack():.1f} ps"
        print(f"dzh_t2t: {status} ({time.monotonic() - start:.0f} s)", flush=True)

    failing = write_report(report, args.build, units, instances, top, linked)
    print(f"wrote {report.relative_to(ROOT)}")
    if (top and top.error) or any(job.error for job in instances):
        return 2
    return 1 if failing else 0


if __name__ == "__main__":
    sys.exit(main())
