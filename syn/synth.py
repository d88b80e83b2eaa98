#!/usr/bin/env python3
"""Synthesize a build with Yosys and time it with OpenSTA at the slow corner."""
import argparse
import collections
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
        self.cut = []
        self.cut_paths = {}
        self.port_changes = []
        self.port_check = {}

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


def up_to_date(out, outputs, env, scripts=()):
    file_list = pathlib.Path(env["SYN_FILE_LIST"])
    names = [line.strip() for line in file_list.read_text().splitlines()]
    sources = [ROOT / name for name in names if name.endswith(".sv")]
    sources += [file_list, SYN / "synth.tcl", *scripts]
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
    return run_yosys(job, env, mode, units, outputs)


def run_yosys(job, env, mode, units, outputs, log="yosys.log", **extra):
    for name in outputs:
        (job.out / name).unlink(missing_ok=True)
    env = dict(env, SYN_OUT=str(job.out), SYN_MODE=mode, SYN_TOP=job.name, SYN_UNITS=units,
               **extra)
    status = subprocess.run(
        ["yosys", "-q", "-l", str(job.out / log), "-c", str(SYN / "synth.tcl")],
        cwd=ROOT, env=env, stdout=subprocess.DEVNULL, stderr=subprocess.DEVNULL)
    if status.returncode != 0 or not all((job.out / name).exists() for name in outputs):
        return f"yosys failed, see {(job.out / log).relative_to(ROOT)}"
    return None


REST_OUTPUTS = ["netlist.v", "stat.json", "netlist.json", "cut.txt", "ports.txt"]


def child_regex(pattern):
    """Tcl regular expression of an instance glob, whose * and ? stay within one name."""
    return "".join({"*": "[^.]*", "?": "[^.]"}.get(char, re.escape(char)) for char in pattern)


def read_cut(job):
    """Fill the cut children and port changes of a rest block from its records."""
    job.cut_paths = {}
    for line in (job.out / "cut.txt").read_text().splitlines():
        pattern, *paths = line.split()
        job.cut_paths[pattern] = paths
    job.port_changes = [line.split() for line in (job.out / "ports.txt").read_text().splitlines()]


def synthesize_rest(job, env, reuse=False):
    """Synthesize a block without its cut children; return an error or None."""
    job.out.mkdir(parents=True, exist_ok=True)
    if reuse:
        missing = [name for name in REST_OUTPUTS if not (job.out / name).exists()]
        return f"no {', '.join(missing)} to reuse" if missing else None
    if up_to_date(job.out, REST_OUTPUTS, env, [pathlib.Path(__file__)]):
        read_cut(job)
        if list(job.cut_paths) == job.cut:
            return None
    for name in REST_OUTPUTS:
        (job.out / name).unlink(missing_ok=True)

    error = run_yosys(job, env, "cut", job.module, ["cut.json", "matches.txt"], "yosys_cut.log",
                      SYN_CUT=" ".join(child_regex(pattern) for pattern in job.cut))
    if error:
        return error
    paths = {pattern: [] for pattern in job.cut}
    for line in (job.out / "matches.txt").read_text().splitlines():
        index, path = line.split(" ", 1)
        paths[job.cut[int(index)]].append(path)
    missing = [pattern for pattern, found in paths.items() if not found]
    if missing:
        return f"no instance matches {', '.join(missing)}"
    children = sorted({path for found in paths.values() for path in found})
    try:
        changes = cut_design(job.out / "cut.json", job.out / "rest.json", job.name, children)
    except (ValueError, KeyError) as error:
        return f"cannot cut the children ({error})"
    (job.out / "ports.txt").write_text("".join(" ".join(map(str, line)) + "\n"
                                               for line in changes))

    error = run_yosys(job, env, "rest", job.module, ["netlist.v", "stat.json", "netlist.json"])
    if error:
        return error
    (job.out / "cut.txt").write_text("".join(f"{pattern} {' '.join(sorted(found))}\n"
                                             for pattern, found in paths.items()))
    read_cut(job)
    return None


def port_name(name, first, last, width, taken):
    """A plain name for bits first to last of a net, unique among the names taken."""
    name = re.sub(r"[^A-Za-z0-9]+", "_", name).strip("_")
    if last - first + 1 < width:
        name += f"_{last}_{first}" if last > first else f"_{first}"
    while name in taken:
        name += "_cut"
    taken.add(name)
    return name


def runs(indices):
    """Consecutive runs of sorted indices, as (first, last) pairs."""
    result = []
    for index in indices:
        if result and index == result[-1][1] + 1:
            result[-1][1] = index
        else:
            result.append([index, index])
    return result


def cut_design(source, target, top, children):
    """Take the cut children out of the flat block of a Yosys JSON file and give the block a port
    for every net that joins its own logic to them; return the port changes."""
    design = json.loads(source.read_text())
    module = design["modules"][top]
    cells = module["cells"]
    for path in children:
        outer = [other for other in children if path.startswith(other + ".")]
        if outer:
            raise ValueError(f"{path} is inside {outer[0]}, which is cut as well")
        if path not in cells:
            raise ValueError(f"no cell {path} after flattening")
        if "blackbox" not in design["modules"][cells[path]["type"]]["attributes"]:
            raise ValueError(f"{path} was not kept as a box")

    # drivers and loads of every bit, split between the cut children and the logic that stays
    cut = set(children)
    cut_driven, cut_read, own_driven, own_read = set(), set(), set(), set()
    pins = collections.defaultdict(list)
    for name, cell in cells.items():
        for pin, bits in cell["connections"].items():
            direction = cell["port_directions"][pin]
            for index, bit in enumerate(bits):
                if isinstance(bit, str):
                    continue
                if name in cut:
                    pins[bit].append((f"{name}.{pin}", index, len(bits)))
                    driven, read = cut_driven, cut_read
                else:
                    driven, read = own_driven, own_read
                if direction != "input":
                    driven.add(bit)
                if direction != "output":
                    read.add(bit)

    ports = module["ports"]
    port_bits = {direction: {bit for port in ports.values() if port["direction"] == direction
                             for bit in port["bits"] if not isinstance(bit, str)}
                 for direction in ("input", "output")}
    if port_bits["input"] & cut_driven:
        raise ValueError("a cut child drives an input of the block")

    # an input stays whole while any of its bits is read, and an output loses the bits that a
    # cut child drives
    passed = port_bits["output"] - cut_driven
    taken = set(module["netnames"]) | set(ports)
    changes = []
    kept_ports = {}
    for name, port in ports.items():
        bits = port["bits"]
        if port["direction"] == "input":
            kept = [any(bit in own_read or bit in passed for bit in bits)] * len(bits)
        else:
            kept = [isinstance(bit, str) or bit not in cut_driven for bit in bits]
        if all(kept):
            kept_ports[name] = port
            continue
        changes.append(("removed", port["direction"], name, len(bits), "-"))
        for first, last in runs([index for index, keep in enumerate(kept) if keep]):
            part = port_name(name, first, last, len(bits), taken)
            run = bits[first:last + 1]
            kept_ports[part] = {"direction": "output", "bits": run}
            module["netnames"][part] = {"hide_name": 0, "bits": run, "attributes": {}}
            changes.append(("kept", "output", part, len(run), f"{name}[{last}:{first}]"))

    # every other net between the children and the logic that stays becomes a port, named after
    # the net, or after a child pin where the net has no name of its own
    roles = {bit: "input" for bit in cut_driven & own_read}
    roles.update({bit: "output" for bit in (cut_read & own_driven) - port_bits["output"]})
    scopes = [name + "." for name, cell in cells.items() if cell["type"] == "$scopeinfo"]
    homes = {}
    widths = {}
    for name, net in module["netnames"].items():
        if net.get("hide_name") or name in kept_ports or not roles.keys() & set(net["bits"]):
            continue
        # names from the module itself come first, and among them those of internal nets
        depth = sum(name.startswith(scope) for scope in scopes)
        offset = net.get("offset", 0)
        for index, bit in enumerate(net["bits"]):
            if bit in roles:
                key = (0, depth, name in ports, len(name), name, index + offset)
                homes[bit] = min(homes.get(bit, key), key)
        widths[name] = len(net["bits"])
    for bit in roles.keys() - homes.keys():
        name, index, width = min(pins[bit])
        homes[bit] = (1, 0, False, len(name), name, index)
        widths[name] = width

    groups = collections.defaultdict(dict)
    for bit, role in roles.items():
        name, index = homes[bit][-2:]
        groups[(name, role)][index] = bit
    added = {}
    for (name, role), bits in sorted(groups.items()):
        for first, last in runs(sorted(bits)):
            # a port that carries the whole of a net with a plain name keeps the name
            if last - first + 1 == widths[name] and re.fullmatch(r"\w+", name):
                part = name
            else:
                part = port_name(name, first, last, widths[name], taken)
            run = [bits[index] for index in range(first, last + 1)]
            added[part] = {"direction": role, "bits": run}
            module["netnames"].setdefault(part, {"hide_name": 0, "bits": run, "attributes": {}})
            changes.append(("new", role, part, len(run), f"{name}[{last}:{first}]"))

    module["ports"] = {**kept_ports, **added}
    for path in children:
        design["modules"].pop(cells.pop(path)["type"], None)
    target.write_text(json.dumps(design))
    return changes


def check_ports(job):
    """Count the new port bits that synthesis left without a load or tied to a constant, and the
    output bits without a driver; return an error or None."""
    design = json.loads((job.out / "netlist.json").read_text())
    module = design["modules"][job.name]
    driven, read, tied = set(), set(), set()
    for cell in module["cells"].values():
        directions = cell.get("port_directions")
        if directions is None:
            return f"no pin directions for cell type {cell['type']}"
        for pin, bits in cell["connections"].items():
            for bit in bits:
                if directions[pin] != "input":
                    driven.add(bit)
                    if cell["type"].startswith("TIE"):
                        tied.add(bit)
                if directions[pin] != "output":
                    read.add(bit)
    ports = module["ports"]
    inputs = {bit for port in ports.values() if port["direction"] == "input" for bit in port["bits"]}
    outputs = {bit for port in ports.values() if port["direction"] == "output"
               for bit in port["bits"]}
    new = {name: direction for change, direction, name, *_ in job.port_changes if change == "new"}
    missing = [name for name in new if name not in ports]
    if missing:
        return f"new port {missing[0]} missing from the netlist"
    sources = driven | inputs
    loads = read | outputs
    check = {"unread": [], "tied": [], "undriven": []}
    for name, port in ports.items():
        bits = port["bits"]
        if port["direction"] == "output":
            if any(not isinstance(bit, str) and bit not in sources for bit in bits):
                check["undriven"].append(name)
            if name in new and any(isinstance(bit, str) or bit in tied for bit in bits):
                check["tied"].append(name)
        elif name in new and any(bit not in loads for bit in bits):
            check["unread"].append(name)
    check["ports"] = [(name, port["direction"], len(port["bits"])) for name, port in ports.items()]
    job.port_check = check
    if check["undriven"]:
        return f"output {check['undriven'][0]} has an undriven bit"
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
    if job.cut:
        job.error = synthesize_rest(job, env, reuse)
        if not job.error:
            try:
                read_cut(job)
                job.error = check_ports(job)
            except (OSError, ValueError, KeyError) as error:
                job.error = f"no port check ({error})"
    else:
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


def run_blocks(modules, build, jobs, build_dir, env, reuse, cut=()):
    """Synthesize submodules as layout blocks, each named like a unit instance after its path."""
    blocks = []
    for module in modules:
        match = re.fullmatch(r"dzh_(\w+)\$(dzh_t2t\..+)", module)
        if not match:
            print(f"not a submodule name: {module}")
            return 2
        name = re.sub(r"[^A-Za-z0-9]+", "_", match[2])
        unit = match[1]
        if cut:
            # the suffix keeps the block apart from the unit netlist of make synth
            name += "_rest"
            unit += "_rest"
        job = Job(name, unit, module, build_dir / name)
        job.cut = list(cut)
        blocks.append(job)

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


def cut_section(job):
    path = job.module.split("$", 1)[1]
    lines = ["", "## Cut children", "",
             f"`{job.name}` is `{path}` without the child instances below. Every net that joined "
             "its own logic to a cut child is a port of the block, an input where the child drives "
             "it and an output where the child reads it.", "",
             "| Cut | Instances |", "|---|---|"]
    for pattern in job.cut:
        found = job.cut_paths.get(pattern, [])
        lines.append(f"| `{pattern}` | {', '.join(f'`{name}`' for name in found) or 'none'} |")
    if not job.port_check:
        return lines

    def total(rows):
        return f"{len(rows)} | {sum(int(row[3]) for row in rows)}"

    removed = [row for row in job.port_changes if row[0] == "removed"]
    parts = [row for row in job.port_changes if row[0] == "kept"]
    new = {direction: [row for row in job.port_changes if row[:2] == ["new", direction]]
           for direction in ("input", "output")}
    changed = {row[2] for row in parts + new["input"] + new["output"]}
    kept = [("", "", name, width) for name, _, width in job.port_check["ports"]
            if name not in changed]
    everything = [("", "", name, width) for name, _, width in job.port_check["ports"]]
    lines += ["", "| Ports | Count | Bits |", "|---|---:|---:|",
              f"| Ports of the module kept whole | {total(kept)} |",
              f"| Ports of the module left out or split | {total(removed)} |"]
    if parts:
        lines.append(f"| Parts of split outputs, driven by the block | {total(parts)} |")
    lines += [f"| New inputs, driven by a cut child | {total(new['input'])} |",
              f"| New outputs, read by a cut child | {total(new['output'])} |",
              f"| Block | {total(everything)} |", ""]
    unread = ", ".join(f"`{name}`" for name in job.port_check["unread"]) or "none"
    tied = ", ".join(f"`{name}`" for name in job.port_check["tied"]) or "none"
    lines += [f"New inputs with a bit that drives no cell after synthesis: {unread}.",
              f"New outputs with a bit tied to a constant: {tied}.",
              "The nets that the new ports carry are listed in `ports.txt` of the block's folder."]
    return lines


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

    for job in instances:
        if job.cut:
            lines += cut_section(job)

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
    parser.add_argument("--cut", action="append",
                        help="with one --block, leave out this child instance, named by its path "
                             "below the block with * for any index, for example 'g_bank[*].u_bank' "
                             "(repeatable); the block is then named with _rest appended")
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

    if args.cut and (not args.block or len(args.block) > 1):
        print("--cut takes exactly one --block")
        return 2
    if any(not re.fullmatch(r"[\w.\[\]*?]+", child) for child in args.cut or []):
        print("--cut takes instance paths such as u_evt or g_bank[*].u_bank")
        return 2
    if args.block:
        if args.link or args.unit or args.instance:
            print("--block takes no --unit, --instance or --link")
            return 2
        return run_blocks(args.block, args.build, args.jobs, build_dir, env, args.reuse,
                          args.cut or ())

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
