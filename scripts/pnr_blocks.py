#!/usr/bin/env python3
"""Lay out every block of syn/pnr_blocks.txt with the OpenROAD flow and print their sign-off."""
import argparse
import concurrent.futures
import hashlib
import json
import os
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
SYN = ROOT / "syn"
PNR_DIR = ROOT / "build" / "pnr"
BLOCK_DIR = PNR_DIR / "blocks"
TOP = "dzh_t2t"
KINDS = ["instance", "block", "rest"]
BUILDS = ["large", "small"]

sys.path.insert(0, str(ROOT / "scripts"))
import pnr_report  # noqa: E402


class ListError(Exception):
    pass


class Block:
    def __init__(self, line, name, build, kind, module, cuts, alike):
        self.line = line
        self.name = name
        self.build = build
        self.kind = kind
        self.module = module
        self.cuts = cuts
        self.alike = alike
        self.definition, _, self.path = module.partition("$")
        self.error = None

    @property
    def netlist_dir(self):
        syn_dir = "syn" if self.build == "large" else f"syn-{self.build}"
        return ROOT / "build" / syn_dir / f"{TOP}_{self.name}"

    @property
    def netlist(self):
        return self.netlist_dir / "netlist.v"

    @property
    def design(self):
        return f"{TOP}_{self.name}" if self.build == "large" else f"{TOP}_{self.build}_{self.name}"

    def synth_args(self, cut_paths):
        args = [] if self.build == "large" else ["--build", self.build]
        if self.kind == "instance":
            return args + ["--instance", f"{TOP}_{self.name}"]
        args += ["--block", self.module]
        for path in cut_paths:
            args += ["--cut", path]
        return args


def read_list(path):
    blocks = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        where = f"{path.relative_to(ROOT)}:{number}"
        if len(words) < 4:
            raise ListError(f"{where}: expected a name, build, kind and module")
        name, build, kind, module, *options = words
        if build not in BUILDS:
            raise ListError(f"{where}: unknown build {build}")
        if kind not in KINDS:
            raise ListError(f"{where}: unknown kind {kind}")
        if not re.fullmatch(rf"dzh_\w+\${TOP}\.\S+", module):
            raise ListError(f"{where}: {module} is not a submodule name")
        lists = {"cut": [], "for": []}
        target = None
        for word in options:
            if word in lists:
                target = lists[word]
            elif target is None:
                raise ListError(f"{where}: '{word}' follows no 'cut' or 'for'")
            else:
                target.append(word)
        if (kind == "rest") != bool(lists["cut"]):
            raise ListError(f"{where}: a rest block and only a rest block lists cut children")
        blocks.append(Block(where, name, build, kind, module, lists["cut"], lists["for"]))
    names = [block.name for block in blocks]
    twice = sorted({name for name in names if names.count(name) > 1})
    if twice:
        raise ListError(f"{', '.join(twice)} listed more than once")
    return blocks


# hierarchy of a build as read_slang elaborates it

def sources(build):
    file_list = ROOT / "rtl" / f"dzh_t2t_{build}.f"
    names = [line.strip() for line in file_list.read_text().splitlines()]
    return [ROOT / name for name in names if name.endswith(".sv")] + [file_list]


AUTO_NAME = re.compile(r"(\$[^\s$]*)\$(\d+)")
CONSTANT = re.compile(r"\d+'[01xz]+")
SIGNAL = re.compile(r"[\\$]\S+(?: \[\d+(?::\d+)?\])?")


def module_hash(path, modules, hashes):
    """Hash of a module and its submodules, free of its instance path and of Yosys name counters."""
    if path in hashes:
        return hashes[path]
    module = modules[path]
    body = module["body"].replace(path + ".", "@.").replace(path, "@")
    numbers = {}
    counts = {}

    def rename(match):
        key = match.groups()
        if key not in numbers:
            numbers[key] = counts[key[0]] = counts.get(key[0], -1) + 1
        return f"{key[0]}${numbers[key]}"

    digest = hashlib.sha1(AUTO_NAME.sub(rename, body).encode())
    for instance, child in sorted(module["children"].items()):
        digest.update(f"{instance} {module_hash(child, modules, hashes)}".encode())
    hashes[path] = digest.hexdigest()
    return hashes[path]


def read_rtlil(path):
    modules = {}
    module = cell = None
    for line in path.open():
        if line.startswith("module "):
            name = line.split()[1].lstrip("\\")
            module = {"definition": name.split("$")[0], "body": [], "cells": {}, "ports": [],
                      "logic": 0}
            modules[name.split("$", 1)[-1]] = module
            continue
        if module is None:
            continue
        if line.startswith("end"):
            module["body"] = "".join(module["body"])
            module = None
            continue
        module["body"].append(line)
        words = line.split()
        if line.startswith("  wire") and ("input" in words or "output" in words):
            module["ports"].append(words[-1])
        elif line.startswith("  cell "):
            cell_type, instance = words[1].lstrip("\\"), words[2].lstrip("\\")
            cell = None
            if "$" in cell_type and not cell_type.startswith("$"):
                cell = {"module": cell_type.split("$", 1)[1], "ties": {}, "ports": []}
                module["cells"][instance] = cell
            elif cell_type not in ("$buf", "$pos"):
                module["logic"] += 1
        elif line.startswith("    connect ") and cell is not None:
            port, value = words[1], " ".join(words[2:])
            cell["ports"].append(port)
            # constant bits keep their place, signals do not count
            if CONSTANT.search(value):
                cell["ties"][port] = SIGNAL.sub("_", value)
        elif line.startswith("  end"):
            cell = None

    tree = {}
    for path, module in modules.items():
        module["children"] = {instance: cell["module"] for instance, cell in module["cells"].items()
                              if cell["module"] in modules}
    hashes = {}
    for path, module in modules.items():
        if path != TOP and not path.startswith(TOP + "."):
            continue
        ties = {}
        for instance, cell in module["cells"].items():
            child = modules.get(cell["module"])
            if child is None:
                continue
            # an input left open is a tie-off too
            open_ports = sorted(set(child["ports"]) - set(cell["ports"]))
            ties[instance] = {"ties": cell["ties"], "open": open_ports}
        tree[path] = {"definition": module["definition"], "children": module["children"],
                      "hash": module_hash(path, modules, hashes), "ties": ties,
                      "logic": module["logic"]}
    return tree


def hierarchy(build):
    """Elaborate the build once per change of its RTL and keep the instance tree."""
    out = PNR_DIR / f"hierarchy_{build}.json"
    inputs = sources(build) + [SYN / "fakeram_blackbox.sv", pathlib.Path(__file__)]
    if out.exists() and all(path.stat().st_mtime < out.stat().st_mtime for path in inputs):
        return json.loads(out.read_text())

    PNR_DIR.mkdir(parents=True, exist_ok=True)
    rtlil = PNR_DIR / f"hierarchy_{build}.il"
    log = PNR_DIR / f"hierarchy_{build}.log"
    script = (f"read_slang -D SYNTHESIS --keep-hierarchy --compat=vcs --ignore-assertions "
              f"syn/fakeram_blackbox.sv -f rtl/dzh_t2t_{build}.f --top {TOP}; "
              f"hierarchy -top {TOP}; write_rtlil {rtlil}")
    print(f"elaborating the {build} build for its instance tree", flush=True)
    status = subprocess.run(["yosys", "-q", "-l", str(log), "-p", script], cwd=ROOT,
                            env=dict(os.environ, TMPDIR="/tmp"), stdout=subprocess.DEVNULL,
                            stderr=subprocess.DEVNULL)
    if status.returncode != 0 or not rtlil.exists():
        raise ListError(f"elaboration failed, see {log.relative_to(ROOT)}")
    tree = read_rtlil(rtlil)
    rtlil.unlink()
    if TOP not in tree:
        raise ListError(f"no {TOP} in the elaborated {build} build")
    out.write_text(json.dumps(tree, indent=1, sort_keys=True) + "\n")
    return tree


# coverage of the large build

def pattern(text):
    return re.compile(re.escape(text).replace(r"\*", r"[^.]*"))


def descendants(tree, path):
    below = [path]
    for child in tree[path]["children"].values():
        below += descendants(tree, child)
    return below


def parent_of(tree, path):
    for candidate, module in tree.items():
        for instance, child in module["children"].items():
            if child == path:
                return candidate, instance
    return None, None


def cut_paths(tree, block, path):
    found = []
    below = descendants(tree, path)[1:]
    for cut in block.cuts:
        match = pattern(cut)
        hits = [child for child in below if match.fullmatch(child[len(path) + 1:])]
        if not hits:
            raise ListError(f"{block.line}: cut {cut} matches no instance under {short(path)}")
        found += hits
    nested = [hit for hit in found if any(hit.startswith(other + ".") for other in found)]
    if nested:
        raise ListError(f"{block.line}: {short(nested[0])} lies inside another cut child")
    return sorted(set(found))


def short(path):
    return path.removeprefix(TOP + ".")


def members(tree, block):
    """The instances that a block stands for, checked to be alike."""
    if block.path not in tree or tree[block.path]["definition"] != block.definition:
        raise ListError(f"{block.line}: no module {block.module} in the large build")
    expected = re.sub(r"[^A-Za-z0-9]+", "_", block.path).removeprefix(TOP + "_")
    expected += "_rest" if block.kind == "rest" else ""
    if block.name != expected:
        raise ListError(f"{block.line}: the netlist of {block.module} is named {expected}")
    paths = [block.path]
    for text in block.alike:
        match = pattern(text)
        hits = [path for path in tree if path != TOP and match.fullmatch(short(path))]
        if not hits:
            raise ListError(f"{block.line}: {text} matches no instance")
        paths += hits
    paths = sorted(set(paths))

    parent, instance = parent_of(tree, block.path)
    if block.kind == "instance" and parent != TOP:
        raise ListError(f"{block.line}: {short(block.path)} is not a unit instance")
    ties = tree[parent]["ties"][instance]
    for path in paths:
        other_parent, other_instance = parent_of(tree, path)
        if tree[path]["hash"] != tree[block.path]["hash"]:
            raise ListError(f"{block.line}: {short(path)} does not elaborate like "
                            f"{short(block.path)}")
        if tree[other_parent]["ties"][other_instance] != ties:
            raise ListError(f"{block.line}: {short(path)} has other tie-offs than "
                            f"{short(block.path)}")
    return paths


def check_coverage(tree, blocks):
    """Map every unit instance to its blocks; return the mapping lines and the errors."""
    errors = []
    owner = {}
    for block in blocks:
        if block.build != "large":
            # a block of a smaller build stands for the large build's instances by name
            paths = [block.path] + [path for text in block.alike for path in tree
                                    if pattern(text).fullmatch(short(path))]
        else:
            try:
                paths = members(tree, block)
            except ListError as error:
                errors.append(str(error))
                continue
        for path in paths:
            if path in owner:
                errors.append(f"{short(path)} is in both {owner[path].name} and {block.name}")
            owner.setdefault(path, block)

    lines = []
    seen = set()

    def cover(path, depth):
        block = owner.get(path)
        indent = "  " * depth
        if block is None:
            errors.append(f"{short(path)} is in no block")
            lines.append(f"{indent}{short(path)}: NOT COVERED")
            return
        seen.add(path)
        note = "" if path == block.path else f", alike of {short(block.path)}"
        lines.append(f"{indent}{short(path)}: {block.name} ({block.kind}{note})")
        if block.kind == "rest":
            try:
                cuts = cut_paths(tree, block, path)
            except ListError as error:
                errors.append(str(error))
                return
            for cut in cuts:
                cover(cut, depth + 1)

    units = sorted(tree[TOP]["children"].values())
    for unit in units:
        cover(unit, 0)
    for path, block in owner.items():
        if path not in seen:
            errors.append(f"{block.name} stands for {short(path)}, which lies inside another block")
    used = {owner[path].name for path in seen}
    errors += [f"{block.line}: {block.name} covers nothing" for block in blocks
               if block.name not in used]
    lines.append(f"{len(units)} unit instances and {len(seen)} instances in all, in "
                 f"{len(used)} layout blocks")
    if tree[TOP]["logic"]:
        lines.append(f"{tree[TOP]['logic']} logic cells of the top level are outside every unit "
                     "and every block")
    return lines, errors


# synthesis and layout

def netlist_current(block, stamp_text):
    outputs = [block.netlist, block.netlist_dir / "stat.json"]
    if not all(path.exists() for path in outputs):
        return False
    built = min(path.stat().st_mtime for path in outputs)
    inputs = sources(block.build) + [SYN / "synth.tcl"]
    if block.kind == "rest":
        inputs.append(SYN / "synth.py")
    if any(path.stat().st_mtime >= built for path in inputs):
        return False
    # the cuts of a rest block are not in its file times
    stamp = BLOCK_DIR / f"{block.name}.synth"
    return block.kind != "rest" or (stamp.exists() and stamp.read_text() == stamp_text)


def synthesize(block, args, stamp_text):
    log = BLOCK_DIR / f"{block.name}.synth.log"
    outputs = [block.netlist, block.netlist_dir / "stat.json"]
    # synth.py keeps a netlist that is newer than the RTL, whatever its cuts were
    for path in outputs:
        path.unlink(missing_ok=True)
    start = time.monotonic()
    with log.open("w") as out:
        subprocess.run([sys.executable, str(SYN / "synth.py"), "--jobs", "1"] + args, cwd=ROOT,
                       env=dict(os.environ, TMPDIR="/tmp"), stdout=out, stderr=subprocess.STDOUT)
    minutes = (time.monotonic() - start) / 60
    if all(path.exists() for path in outputs):
        (BLOCK_DIR / f"{block.name}.synth").write_text(stamp_text)
        print(f"  {block.name}: netlist made in {minutes:.1f} min", flush=True)
    else:
        block.error = f"no netlist, see {log.relative_to(ROOT)}"
        print(f"  {block.name}: {block.error}", flush=True)


def layout_current(block):
    """A finished run whose input is the block's present netlist."""
    try:
        pnr_report.read_run(PNR_DIR, block.design)
    except (pnr_report.ReportError, OSError):
        return False
    return True


def lay_out(block, target, cores):
    log = BLOCK_DIR / f"{block.name}.log"
    command = ["make", "-C", os.environ["FLOW_HOME"], f"DESIGN_CONFIG={SYN / 'config.mk'}",
               f"WORK_HOME={PNR_DIR}", f"DZH_BUILD={block.build}", f"DZH_UNIT={block.name}",
               f"NUM_CORES={cores}", target]
    start = time.monotonic()
    with log.open("w") as out:
        status = subprocess.run(command, cwd=ROOT, env=dict(os.environ, TMPDIR="/tmp"),
                                stdout=out, stderr=subprocess.STDOUT)
    minutes = (time.monotonic() - start) / 60
    if status.returncode != 0:
        block.error = f"flow stopped with exit {status.returncode}, see {log.relative_to(ROOT)}"
        print(f"  {block.name}: {block.error} ({minutes:.1f} min)", flush=True)
    else:
        print(f"  {block.name}: {target} done in {minutes:.1f} min", flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--list", default="syn/pnr_blocks.txt")
    parser.add_argument("--check", action="store_true",
                        help="only check that the list covers every unit instance, and print how")
    parser.add_argument("--blocks", default="",
                        help="lay out only these blocks of the list, separated by commas or spaces")
    parser.add_argument("--jobs", type=int, default=2, help="layouts at a time")
    parser.add_argument("--cores", type=int, default=4, help="threads of each layout")
    parser.add_argument("--synth-jobs", type=int, default=2, help="synthesis runs at a time")
    parser.add_argument("--target", default="finish", help="stage of the flow to run to")
    args = parser.parse_args()

    try:
        blocks = read_list(ROOT / args.list)
        tree = hierarchy("large")
    except (ListError, OSError) as error:
        print(error)
        return 2
    lines, errors = check_coverage(tree, blocks)
    if args.check or errors:
        print("\n".join(lines))
    if errors:
        print("\ncoverage check failed:\n" + "\n".join(f"- {error}" for error in errors))
        return 2
    if args.check:
        print("every unit instance is covered")
        return 0
    if "FLOW_HOME" not in os.environ:
        print("FLOW_HOME is not set")
        return 2

    chosen = blocks
    if args.blocks:
        names = args.blocks.replace(",", " ").split()
        unknown = sorted(set(names) - {block.name for block in blocks})
        if unknown:
            print(f"not in {args.list}: {', '.join(unknown)}")
            return 2
        chosen = [block for block in blocks if block.name in names]
        print(f"{len(chosen)} of the {len(blocks)} blocks of {args.list}")
    BLOCK_DIR.mkdir(parents=True, exist_ok=True)

    # netlists
    jobs = []
    for block in chosen:
        cuts = [short(path)[len(short(block.path)) + 1:]
                for path in (cut_paths(tree, block, block.path) if block.kind == "rest" else [])]
        synth_args = block.synth_args(cuts)
        stamp_text = " ".join(synth_args) + "\n"
        if not netlist_current(block, stamp_text):
            jobs.append((block, synth_args, stamp_text))
    print(f"synthesis: {len(jobs)} of {len(chosen)} netlists missing or older than the RTL",
          flush=True)
    # The first run writes the plain Liberty copies, and a unit instance brings the top-level
    # elaboration up to date, before the others share them.
    first = ([job for job in jobs if job[0].kind == "instance"] + jobs)[:1]
    for job in first:
        synthesize(*job)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.synth_jobs) as pool:
        list(pool.map(lambda job: synthesize(*job), [job for job in jobs if job not in first]))

    # layouts
    runs = [block for block in chosen if not block.error and not layout_current(block)]
    print(f"layout: {len(runs)} of {len(chosen)} blocks to run to {args.target}, {args.jobs} at a "
          f"time with {args.cores} threads each, logs in {BLOCK_DIR.relative_to(ROOT)}",
          flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        list(pool.map(lambda block: lay_out(block, args.target, args.cores), runs))

    broken = [block for block in chosen if block.error]
    if args.target != "finish":
        print(f"{len(runs) - len(broken)} of {len(runs)} runs reached {args.target}")
        return 2 if broken else 0
    print(flush=True)
    status = subprocess.run([sys.executable, str(ROOT / "scripts" / "pnr_report.py")]
                            + [block.design for block in chosen], cwd=ROOT)
    if broken:
        print("\nNo layout from this run: " + ", ".join(
            f"{block.name} ({block.error})" for block in broken))
    return max(status.returncode, 2 if broken else 0)


if __name__ == "__main__":
    sys.exit(main())
