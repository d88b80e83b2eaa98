#!/usr/bin/env python3
"""Draw one-line RTL faults into dv/mutants.tsv and run each against its test on a copy."""
import argparse
import concurrent.futures
import json
import os
import pathlib
import re
import shutil
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "scripts"))
import run_tests  # noqa: E402

TABLE = ROOT / "dv/mutants.tsv"
UNITS = ["pcs_rx", "mac_rx", "parse", "feed", "book", "trig", "risk", "ord", "pcs_tx", "host", "ts", "fec"]
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "reason"]
REMOVED = "# removed\t"

# fixed operator list; a drawn line takes one of those that apply to it
OPERATORS = [
    (re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    (re.compile(r"!=(?!=)"), "=="),
    (re.compile(r"&&"), "||"),
    (re.compile(r"\|\|"), "&&"),
    (re.compile(r"(?<=\s)\+(?=\s)"), "-"),
    (re.compile(r"(?<=\s)-(?=\s)"), "+"),
    (re.compile(r"(?<=\s)>=(?=\s)"), ">"),
    (re.compile(r"(?<=\s)>(?=\s)"), ">="),
    (re.compile(r"(?<![0-9])1'b1"), "1'b0"),
    (re.compile(r"(?<![0-9])1'b0"), "1'b1"),
    (re.compile(r"!(?=[A-Za-z_(])"), ""),
    (re.compile(r"~(?=[A-Za-z_(])"), ""),
]
CONTROL = re.compile(r"\b(if|case)\b|valid|ready|state|stall|busy|full|empty|start|last|first|lock|abort|grant|accept")
SKIP = re.compile(r"^\s*(//|import|localparam|parameter|typedef|input|output|logic|module|endmodule|assert|assume|cover)")
SIM_ONLY = re.compile(r"\$(display|write|error|warning|info|fatal|finish|stop)\b")


def candidates(unit):
    lines = []
    for path in sorted((ROOT / "rtl" / unit).glob("*.sv")):
        if path.name.endswith("_chk.sv"):
            continue
        in_block = False
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//", 1)[0]
            # lines in or next to block comments are left alone
            if in_block or "/*" in code:
                in_block = "*/" not in code.rsplit("/*", 1)[-1]
                continue
            if not code.strip() or SKIP.match(code) or SIM_ONLY.search(code):
                continue
            if any(op.search(code) for op, _ in OPERATORS):
                kind = "control" if CONTROL.search(code) else "data"
                lines.append((unit, str(path.relative_to(ROOT)), number, kind, text))
    return lines


def shuffled(items, seed):
    text = "\n".join("\t".join(map(str, item[:4])) for item in items) + "\n"
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"], capture_output=True).stdout
    src = ROOT / "build" / "mutant_seed"
    src.parent.mkdir(exist_ok=True)
    src.write_bytes(source)
    out = subprocess.run(["shuf", f"--random-source={src}"], input=text, capture_output=True, text=True, check=True)
    order = {}
    for rank, line in enumerate(out.stdout.splitlines()):
        order[line] = rank
    return sorted(items, key=lambda item: order["\t".join(map(str, item[:4]))])


def mutate(text, seed_text):
    code, sep, comment = text.partition("//")
    applicable = [(op, new) for op, new in OPERATORS if op.search(code)]
    op, new = applicable[sum(map(ord, seed_text)) % len(applicable)]
    return op.sub(new, code, count=1) + sep + comment


def first_test(unit):
    path = ROOT / "dv/lists" / f"{unit}.tests"
    if not path.exists():
        return ""
    for line in path.read_text().splitlines():
        line = line.split("#", 1)[0].strip()
        if line:
            return line.split()[0]
    return ""


def read_table():
    rows, removed = [], []
    if not TABLE.exists():
        return rows, removed
    with open(TABLE) as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith(REMOVED):
                values = line[len(REMOVED):].split("\t")
                removed.append(dict(zip(FIELDS, values + [""] * len(FIELDS))))
            elif line.startswith("#") or line.startswith("id\t") or not line.strip():
                continue
            else:
                values = line.split("\t")
                rows.append(dict(zip(FIELDS, values + [""] * len(FIELDS))))
    return rows, removed


def write_table(rows, removed):
    with open(TABLE, "w") as handle:
        handle.write("# Deliberate test bugs (mutants). Each row is a one-line fault that scripts/mutants.py\n")
        handle.write("# applies to a copy of the RTL, never to the product, and runs against the named test.\n")
        handle.write("\t".join(FIELDS) + "\n")
        for row in rows:
            handle.write("\t".join(row[f] for f in FIELDS) + "\n")
        for row in removed:
            handle.write(REMOVED + "\t".join(row[f] for f in FIELDS) + "\n")


def draw(args):
    rows, removed = read_table()
    taken = {(r["file"], r["line"]) for r in rows + removed}
    # edits above a drawn line move it, so its text marks it as taken too
    taken_text = {(r["file"], r["old"]) for r in rows + removed}
    pool = []
    for unit in args.units:
        pool += candidates(unit)
    # shuffle every candidate, drawn or not, so a later draw continues the same order
    pool = [c for c in shuffled(pool, args.seed)
            if (c[1], str(c[2])) not in taken and (c[1], c[4].strip()) not in taken_text]
    # a file filter keeps the order of the whole draw, so it only skips lines of other files
    if args.files:
        pool = [c for c in pool if c[1] in args.files or pathlib.Path(c[1]).name in args.files]
        if not pool:
            raise SystemExit("no candidate line in " + ", ".join(args.files))
    wanted = {"control": args.count // 2, "data": args.count - args.count // 2}
    for row in rows:
        wanted[row["kind"]] -= 1
    next_id = max([int(r["id"]) for r in rows + removed] or [0]) + 1
    added = 0
    for unit, file, number, kind, text in pool:
        if wanted[kind] <= 0:
            continue
        new = mutate(text, f"{file}:{number}")
        if new == text:
            continue
        rows.append(dict(id=str(next_id), unit=unit, file=file, line=str(number), kind=kind,
                         old=text.strip(), new=new.strip(), test=first_test(unit), reason=""))
        next_id += 1
        wanted[kind] -= 1
        added += 1
    write_table(rows, removed)
    print(f"{added} rows added, {len(rows)} rows in {TABLE.relative_to(ROOT)}")


def drop(args):
    rows, removed = read_table()
    for row in rows:
        if row["id"] == args.id:
            row["reason"] = args.reason
            removed.append(row)
            rows.remove(row)
            write_table(rows, removed)
            print(f"row {args.id} removed: {args.reason}")
            return 0
    raise SystemExit(f"no row {args.id}")


def verdict(text, name):
    if re.search(r"^build .*: FAILED", text, re.M):
        return "does not build"
    if re.search(rf"^PASS\s+{re.escape(name)}\s", text, re.M):
        return "survived"
    failed = re.search(rf"^FAIL\s+{re.escape(name)} \((\S+)\) see (\S+)", text, re.M)
    if not failed:
        return "no result"
    code, log = failed.groups()
    if code == "timeout":
        return "timeout"
    # only a failure reported by the running test counts: its checks, assertions or watchdog
    log_text = pathlib.Path(log).read_text(errors="replace") if pathlib.Path(log).exists() else ""
    if re.search(r"TEST FAILED|Assertion failed|%Error|%Fatal", log_text):
        return "killed"
    return "no result"


def cache_env():
    env = dict(os.environ)
    env.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    return env


def built_by_make_test(names):
    digest = run_tests.source_digest()
    tests = {t.name: t for t in run_tests.read_lists(sorted((ROOT / "dv/lists").glob("*.tests")))}
    current = set()
    for name in names:
        result = ROOT / "build/tests/run" / name / "result.json"
        if name not in tests or not result.exists():
            continue
        key = tests[name].key(True)
        data = json.loads(result.read_text())
        if data.get("sources") == digest and data.get("build") == key and (ROOT / "build/tests" / key / "sim").exists():
            current.add(name)
    return current


def run_one(row, out_dir, timeout):
    work = out_dir / f"m{row['id']}"
    if work.exists():
        shutil.rmtree(work)
    for part in ("rtl", "dv", "scripts"):
        shutil.copytree(ROOT / part, work / part)
    target = work / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        # edits above the line move it; it is gone only if its text is no longer there exactly once
        matches = [n for n, text in enumerate(lines) if text.strip() == row["old"]]
        if len(matches) != 1:
            return row, "line gone"
        index = matches[0]
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines))
    result = subprocess.run([sys.executable, "scripts/run_tests.py", "--coverage", "--only", row["test"],
                             "--jobs", "1", "--timeout", str(timeout), "--out", "build/tests"],
                            cwd=work, capture_output=True, text=True, env=cache_env())
    (work / "result.txt").write_text(result.stdout + result.stderr)
    return row, verdict(result.stdout, row["test"])


def run(args):
    rows, _ = read_table()
    if args.only:
        rows = [r for r in rows if r["id"] in args.only]
    if args.units:
        rows = [r for r in rows if r["unit"] in args.units]
    out_dir = ROOT / "build" / "mutants"
    out_dir.mkdir(parents=True, exist_ok=True)

    # The clean testbenches are built first, into the compiler cache, so that each copy compiles
    # only the files its changed line altered. They are the coverage builds of make test, so a
    # testbench that make test built from the current sources is in the cache already and is not
    # built again. A clean tree that fails to build is reported, and its mutants still run and
    # fail on their own.
    tests = sorted({r["test"] for r in rows})
    reused = built_by_make_test(tests)
    if reused:
        print(f"clean testbenches of {len(reused)} of {len(tests)} mutant tests taken from make test", flush=True)
    tests = [t for t in tests if t not in reused]
    if tests:
        clean = subprocess.run([sys.executable, "scripts/run_tests.py", "--coverage", "--build-only",
                                "--only", *tests, "--jobs", str(args.jobs), "--out", "build/mutant_clean"],
                               cwd=ROOT, capture_output=True, text=True, env=cache_env())
        if clean.returncode != 0:
            print(f"clean testbenches of the mutant tests: not all built\n{clean.stdout}{clean.stderr}", flush=True)

    results = []
    with concurrent.futures.ThreadPoolExecutor(args.jobs) as pool:
        for row, outcome in pool.map(lambda r: run_one(r, out_dir, args.timeout), rows):
            results.append((row, outcome))
            print(f"mutant {row['id']:>3} {row['unit']:<7} {row['kind']:<7} {outcome:<14} {row['file']}:{row['line']}",
                  flush=True)
    counts = {}
    for _, outcome in results:
        counts[outcome] = counts.get(outcome, 0) + 1
    print(", ".join(f"{n} {o}" for o, n in sorted(counts.items())))
    # a survivor passes only when it carries a reason (waived or shown equivalent)
    open_rows = [r for r, o in results if o != "killed" and not (o == "survived" and r["reason"])]
    return 1 if open_rows else 0


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    p_draw = sub.add_parser("draw")
    p_draw.add_argument("--seed", type=int, default=2026)
    p_draw.add_argument("--count", type=int, default=30)
    p_draw.add_argument("--units", nargs="*", default=UNITS)
    p_draw.add_argument("--files", nargs="*", help="draw only from these files of the units, by name or path")
    p_run = sub.add_parser("run")
    p_run.add_argument("--only", nargs="*")
    p_run.add_argument("--units", nargs="*")
    p_run.add_argument("--jobs", type=int, default=len(os.sched_getaffinity(0)))
    p_run.add_argument("--timeout", type=int, default=900)
    p_drop = sub.add_parser("drop")
    p_drop.add_argument("id")
    p_drop.add_argument("reason", choices=["does not build", "line gone"])
    args = parser.parse_args()
    return {"draw": draw, "run": run, "drop": drop}[args.command](args)


if __name__ == "__main__":
    sys.exit(main())
