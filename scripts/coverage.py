#!/usr/bin/env python3
"""Merge the coverage data of make test and report RTL line, branch and covergroup coverage."""
import argparse
import collections
import fnmatch
import json
import pathlib
import re
import subprocess
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import run_tests  # noqa: E402

ROOT = run_tests.ROOT
TARGET = 90.0
CODE_KINDS = {"assertion", "checker", "generate", "unreachable"}
BIN_KINDS = {"bin"}
# Verilator gives line points for blocks and the bodies of if arms and case items, and branch
# points for both arms of every if and conditional operator; a case item is a line point only.
LINE_KINDS = {"block", "if", "else", "elsif", "case"}
BRANCH_KINDS = {"if", "else", "cond_then", "cond_else"}
COVER_MODULE = "dv/top/dzh_top_cov.sv"
POINT = re.compile(r"^C '(.*)' (\d+)$")


class Failure(Exception):
    pass


def read_exclusions(path):
    rules = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 4 or not all(f.strip() for f in fields):
            raise Failure(f"{path}:{number}: expected four tab-separated fields: kind, target, pattern, reason")
        kind, target, pattern, reason = (f.strip() for f in fields)
        if kind not in CODE_KINDS | BIN_KINDS:
            raise Failure(f"{path}:{number}: unknown kind '{kind}'")
        if kind in CODE_KINDS and pattern != "*":
            try:
                re.compile(pattern)
            except re.error as error:
                raise Failure(f"{path}:{number}: bad pattern: {error}")
        rules.append({"kind": kind, "target": target, "pattern": pattern, "reason": reason,
                      "where": f"{path.name}:{number}", "matched": 0})
    return rules


def check_data(tests, out_dir, digest):
    problems = []
    files = []
    for test in tests:
        run_dir = out_dir / "run" / test.name
        result_path = run_dir / "result.json"
        data = run_dir / "coverage.dat"
        if not result_path.exists():
            problems.append(f"{test.name}: no result in {result_path}, run make test")
            continue
        result = json.loads(result_path.read_text())
        sim = out_dir / test.key(True) / "sim"
        if not result.get("coverage"):
            problems.append(f"{test.name}: last run was built without coverage")
        elif result.get("test") != test.line():
            problems.append(f"{test.name}: last run used another test line")
        elif result.get("sources") != digest:
            problems.append(f"{test.name}: stale, the sources changed after its last run")
        elif not data.exists():
            problems.append(f"{test.name}: no coverage data ({result.get('code')}), see {run_dir / 'sim.log'}")
        elif not sim.exists() or data.stat().st_mtime < sim.stat().st_mtime:
            problems.append(f"{test.name}: coverage data older than its testbench")
        elif not result.get("passed") and not result.get("known"):
            problems.append(f"{test.name}: failed and is not a known issue")
        else:
            files.append((test, data, result))
    return problems, files


def merge(files, merged):
    merged.parent.mkdir(parents=True, exist_ok=True)
    cmd = ["verilator_coverage", "--write", str(merged), *[str(f) for f in files]]
    try:
        result = subprocess.run(cmd, cwd=ROOT, capture_output=True, text=True)
    except FileNotFoundError:
        raise Failure("verilator_coverage not found")
    if result.returncode != 0 or not merged.exists():
        raise Failure(f"verilator_coverage failed:\n{result.stdout}{result.stderr}")


def parse_points(path):
    points = []
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            raise Failure(f"{path}:{number}: unparsed line: {line[:120]}")
        keys = {}
        for item in match.group(1).split("\x01")[1:]:
            key, _, value = item.partition("\x02")
            keys[key] = value
        if "t" not in keys or "f" not in keys:
            raise Failure(f"{path}:{number}: point without type or file: {line[:120]}")
        keys["count"] = int(match.group(2))
        points.append(keys)
    return points


def relative(name):
    path = pathlib.Path(name)
    if path.is_absolute():
        try:
            return path.resolve().relative_to(ROOT).as_posix()
        except ValueError:
            return path.as_posix()
    return path.as_posix()


def line_set(text):
    lines = set()
    for part in filter(None, text.split(",")):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def source_line(cache, name, number):
    if name not in cache:
        path = ROOT / name
        cache[name] = path.read_text(errors="replace").splitlines() if path.exists() else None
    text = cache[name]
    if text is None:
        raise Failure(f"{name}: source of coverage points not found")
    return text[number - 1] if 0 < number <= len(text) else ""


def code_rule(rules, cache, name, number):
    for rule in rules:
        if rule["kind"] not in CODE_KINDS or not fnmatch.fnmatch(name, rule["target"]):
            continue
        if rule["pattern"] == "*" or re.search(rule["pattern"], source_line(cache, name, number)):
            rule["matched"] += 1
            return rule
    return None


def unit_of(name):
    parts = name.split("/")
    return parts[1] if len(parts) > 2 else parts[0]


def ranges(numbers):
    out = []
    for number in sorted(numbers):
        if out and number == out[-1][1] + 1:
            out[-1][1] = number
        else:
            out.append([number, number])
    return ", ".join(str(a) if a == b else f"{a}-{b}" for a, b in out)


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def analyse(points, rules):
    cache = {}
    branches = collections.defaultdict(int)
    lines = collections.defaultdict(int)
    excluded = collections.Counter()
    bins = collections.OrderedDict()
    for point in points:
        name = relative(point["f"])
        kind = point["t"]
        if kind == "covergroup":
            if name == COVER_MODULE:
                bins[point["h"]] = bins.get(point["h"], 0) + point["count"]
            continue
        if not name.startswith("rtl/"):
            continue
        if kind not in ("line", "branch"):
            continue
        comment = point.get("o", "")
        if comment not in (LINE_KINDS if kind == "line" else BRANCH_KINDS):
            raise Failure(f"{name}:{point.get('l')}: {kind} point of unknown kind '{comment}'")
        number = int(point["l"])
        rule = code_rule(rules, cache, name, number)
        if rule:
            excluded[rule["where"]] += 1
            continue
        if kind == "branch" or comment == "case":
            branches[(name, number, point.get("n", ""), comment)] += point["count"]
        if kind == "line":
            for covered in line_set(point.get("S", "")):
                lines[(name, covered)] += point["count"]
    return lines, branches, bins, excluded


def bin_rule(rules, name):
    for rule in rules:
        if rule["kind"] in BIN_KINDS and fnmatch.fnmatch(name, rule["target"]):
            rule["matched"] += 1
            return rule
    return None


def read_known_bins(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def report(lines, branches, bins, rules, excluded, tests, known_used, known_bins):
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    missed_lines = collections.defaultdict(set)
    missed_branches = collections.defaultdict(list)
    for (name, number), count in lines.items():
        units[unit_of(name)][1] += 1
        if count:
            units[unit_of(name)][0] += 1
        else:
            missed_lines[name].add(number)
    for (name, number, column, comment), count in branches.items():
        units[unit_of(name)][3] += 1
        if count:
            units[unit_of(name)][2] += 1
        else:
            missed_branches[name].append(f"{number}:{comment}")

    text = ["# RTL coverage", ""]
    builds = sorted({t.build for t in tests})
    text.append(f"Merged from {len(tests)} tests of `make test` on the {' and '.join(builds)} "
                f"build{'s' if len(builds) > 1 else ''}. "
                f"Target: {TARGET:.0f} % of lines and {TARGET:.0f} % of branches.")
    if known_used:
        text.append("")
        text.append("Tests listed as known issues whose data is included: " + ", ".join(sorted(known_used)) + ".")
    text += ["", "## Code coverage by unit", "",
             "| Unit | Lines hit | Lines | Lines % | Branches hit | Branches | Branches % |",
             "|---|---:|---:|---:|---:|---:|---:|"]
    total = [0, 0, 0, 0]
    for unit in sorted(units):
        row = units[unit]
        total = [a + b for a, b in zip(total, row)]
        text.append(f"| {unit} | {row[0]} | {row[1]} | {percent(row[0], row[1]):.1f} | "
                    f"{row[2]} | {row[3]} | {percent(row[2], row[3]):.1f} |")
    line_pct = percent(total[0], total[1])
    branch_pct = percent(total[2], total[3])
    text.append(f"| **total** | {total[0]} | {total[1]} | {line_pct:.1f} | "
                f"{total[2]} | {total[3]} | {branch_pct:.1f} |")

    text += ["", "## Exclusions", "", "| Rule | Kind | Target | Pattern | Points | Reason |", "|---|---|---|---|---:|---|"]
    for rule in rules:
        count = excluded.get(rule["where"], 0) if rule["kind"] in CODE_KINDS else rule["matched"]
        pattern = rule["pattern"].replace("|", "\\|")
        text.append(f"| {rule['where']} | {rule['kind']} | `{rule['target']}` | `{pattern}` | {count} | {rule['reason']} |")

    text += ["", "## Covergroup bins", "", "| Bin | Hits | Status |", "|---|---:|---|"]
    bins_missed = []
    bins_known = []
    bins_now_hit = []
    for name, count in bins.items():
        rule = None if count else bin_rule(rules, name)
        if count:
            status = "hit"
            if name in known_bins:
                bins_now_hit.append(name)
        elif rule:
            status = f"excluded ({rule['where']}): {rule['reason']}"
        elif name in known_bins:
            status = f"NOT HIT, known issue: {known_bins[name]}"
            bins_known.append(name)
        else:
            status = "NOT HIT"
            bins_missed.append(name)
        text.append(f"| `{name}` | {count} | {status} |")

    unused = [r["where"] for r in rules if r["matched"] == 0]

    text += ["", "## Largest uncovered areas", "", "| File | Lines missed | Branches missed |", "|---|---:|---:|"]
    worst = sorted(set(missed_lines) | set(missed_branches),
                   key=lambda n: -(len(missed_lines.get(n, ())) + len(missed_branches.get(n, ()))))
    for name in worst[:15]:
        text.append(f"| `{name}` | {len(missed_lines.get(name, ()))} | {len(missed_branches.get(name, ()))} |")

    text += ["", "## Uncovered lines and branches", ""]
    for name in sorted(set(missed_lines) | set(missed_branches)):
        text.append(f"- `{name}`")
        if missed_lines.get(name):
            text.append(f"  - lines {ranges(missed_lines[name])}")
        if missed_branches.get(name):
            text.append(f"  - branches {', '.join(missed_branches[name])}")

    failures = []
    if total[1] == 0:
        failures.append("no RTL coverage points in the data")
    if not bins:
        failures.append(f"no covergroup bins from {COVER_MODULE} in the data")
    if line_pct < TARGET:
        failures.append(f"line coverage {line_pct:.1f} % is below {TARGET:.0f} %")
    if branch_pct < TARGET:
        failures.append(f"branch coverage {branch_pct:.1f} % is below {TARGET:.0f} %")
    if bins_missed:
        failures.append(f"{len(bins_missed)} covergroup bins neither hit nor excluded: " + ", ".join(bins_missed))
    text += ["", "## Result", ""]
    text.append(f"Lines {total[0]} of {total[1]} ({line_pct:.1f} %), branches {total[2]} of {total[3]} "
                f"({branch_pct:.1f} %), bins {sum(1 for c in bins.values() if c)} of {len(bins)} hit.")
    for where in unused:
        text.append(f"Exclusion {where} matches nothing and can be removed.")
    if bins_known:
        text.append(f"Known issues: {len(bins_known)} covergroup bins not hit: " + ", ".join(bins_known) + ".")
    for name in bins_now_hit:
        text.append(f"Bin {name} is hit now: remove it from the known list.")
    for failure in failures:
        text.append(f"FAILED: {failure}")
    if not failures:
        text.append("PASSED")
    return "\n".join(text) + "\n", failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", default="build/tests", help="output folder of make test")
    parser.add_argument("--report", default="build/coverage/report.md")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.tsv")
    parser.add_argument("--known", default="dv/coverage/bins.known",
                        help="bins not hit yet, each a known issue with its reason")
    parser.add_argument("--list", nargs="*", default=None, help="test list files")
    parser.add_argument("--partial", action="store_true",
                        help="report from the tests that have valid data, and still fail")
    args = parser.parse_args()

    try:
        lists = [pathlib.Path(p) for p in args.list] if args.list else sorted((ROOT / "dv/lists").glob("*.tests"))
        tests = run_tests.read_lists(lists)
        rules = read_exclusions(ROOT / args.exclusions)
        out_dir = (ROOT / args.out).resolve()
        problems, files = check_data(tests, out_dir, run_tests.source_digest())
        for problem in problems:
            print(f"coverage: {problem}")
        if problems and not args.partial:
            raise Failure(f"{len(problems)} of {len(tests)} tests have no valid coverage data")
        if not files:
            raise Failure("no coverage data")

        report_path = ROOT / args.report
        merged = report_path.parent / "merged.dat"
        merge([f[1] for f in files], merged)
        lines, branches, bins, excluded = analyse(parse_points(merged), rules)
        known_used = [t.name for t, _, r in files if not r.get("passed")]
        known_bins = read_known_bins(ROOT / args.known)
        text, failures = report(lines, branches, bins, rules, excluded, [f[0] for f in files], known_used,
                                known_bins)
        if problems:
            text = (f"PARTIAL: {len(problems)} of {len(tests)} tests have no valid data, so these figures are "
                    "not the coverage of make test.\n\n") + text
            failures.append(f"{len(problems)} tests without valid coverage data")
        report_path.write_text(text)
        print(text, end="")
        print(f"report written to {report_path.relative_to(ROOT)}")
    except Failure as error:
        print(f"coverage FAILED: {error}")
        return 1
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
