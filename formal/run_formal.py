#!/usr/bin/env python3
"""Run every task of every formal/*.sby file with SymbiYosys and print a table of the results.

A proof that does not pass fails the run unless dv/lists/formal.known names it with a reason."""
import argparse
import concurrent.futures
import os
import pathlib
import re
import signal
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
FORMAL = ROOT / "formal"


def sections(path):
    result = {}
    name = None
    for line in path.read_text().splitlines():
        match = re.match(r"^\[(\w+)\]\s*$", line)
        if match:
            name = match.group(1)
            result[name] = []
        elif name and line.strip() and not line.lstrip().startswith("#"):
            result[name].append(line.strip())
    return result


def for_task(lines, task):
    # keep lines without a task prefix and those whose prefix names the task
    kept = []
    for line in lines:
        match = re.match(r"^([\w ]+):\s*(.*)$", line)
        if match and all(re.fullmatch(r"\w+", word) for word in match.group(1).split()):
            if task in match.group(1).split():
                kept.append(match.group(2))
        else:
            kept.append(line)
    return kept


class Proof:
    def __init__(self, path, task):
        self.path = path
        self.task = task
        self.name = path.stem + ("_" + task if task else "")
        parts = sections(path)
        options = dict(line.split(None, 1) for line in for_task(parts.get("options", []), task))
        engines = for_task(parts.get("engines", []), task)
        self.mode = options.get("mode", "")
        self.depth = options.get("depth", "20")
        self.engine = "; ".join(engines)

    def bound(self):
        return "unbounded" if self.mode == "prove" else f"depth {self.depth}"


def discover(only):
    proofs = []
    for path in sorted(FORMAL.glob("*.sby")):
        tasks = sections(path).get("tasks", []) or [""]
        for task in tasks:
            task = task.split()[0] if task else ""
            proof = Proof(path, task)
            if not only or proof.name in only or path.stem in only:
                proofs.append(proof)
    return proofs


def read_known():
    known = {}
    path = ROOT / "dv" / "lists" / "formal.known"
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                if not reason.strip():
                    raise SystemExit(f"{path}: {name} has no reason")
                known[name] = reason.strip()
    return known


def run(proof, out, timeout):
    workdir = out / proof.name
    command = ["sby", "-f", "-d", str(workdir), str(proof.path)]
    if proof.task:
        command.append(proof.task)
    start = time.monotonic()
    # sby leaves its solvers behind when only it is killed, so the whole group is ended
    process = subprocess.Popen(command, cwd=FORMAL, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        text, _ = process.communicate(timeout=timeout)
        match = re.search(r"DONE \((\w+), rc=\d+\)", text)
        status = match.group(1) if match else "ERROR"
        if status == "PASS" and process.returncode != 0:
            status = "ERROR"
    except subprocess.TimeoutExpired:
        os.killpg(process.pid, signal.SIGKILL)
        process.communicate()
        status = "TIMEOUT"
    return proof, status, time.monotonic() - start


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=240, help="seconds per proof")
    parser.add_argument("--out", default=str(ROOT / "build" / "formal"))
    parser.add_argument("--only", nargs="*", default=[], help="proof or sby file names")
    args = parser.parse_args()

    os.environ.setdefault("TMPDIR", "/tmp")
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    proofs = discover(set(args.only))
    if not proofs:
        print("no proof selected")
        return 1

    results = []
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run, proof, out, args.timeout) for proof in proofs]
        for future in concurrent.futures.as_completed(futures):
            proof, status, seconds = future.result()
            print(f"{proof.name}: {status} in {seconds:.0f} s", flush=True)
            results.append((proof, status, seconds))

    known = read_known()
    results.sort(key=lambda item: item[0].name)
    rows = [("Proof", "Engine", "Depth", "Result", "Time")]
    passed = failed = known_failed = 0
    for proof, status, seconds in results:
        result = status
        if status == "PASS":
            passed += 1
            if proof.name in known:
                result = "PASS (listed as known, remove it)"
        elif proof.name in known:
            known_failed += 1
            result = f"{status} (known issue)"
        else:
            failed += 1
        rows.append((proof.name, proof.engine, proof.bound(), result, f"{seconds:.0f} s"))
    widths = [max(len(row[i]) for row in rows) for i in range(5)]
    print()
    for row in rows:
        print("  ".join(cell.ljust(width) for cell, width in zip(row, widths)).rstrip())
    for proof, status, _ in results:
        if status != "PASS" and proof.name in known:
            print(f"known issue {proof.name}: {known[proof.name]}")
    print(f"\n{passed} passed, {failed} failed, {known_failed} known issues")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
