#!/usr/bin/env python3
import argparse
import collections
import fnmatch
import pathlib
import re
import subprocess
import sys

ROOT = pathlib.Path(__file__).resolve().parent.parent.parent
TARGET = 90.0
FIELD = re.compile(r"\x01([^\x02]+)\x02([^\x01]*)")

sys.path.insert(0, str(ROOT / "dv"))
from run_tests import read_known


def parse(path):
    points = []
    for line in path.read_text(errors="replace").splitlines():
        if not line.startswith("C '"):
            continue
        key, _, count = line[3:].rpartition("' ")
        points.append((dict(FIELD.findall(key)), int(count)))
    return points


def read_exclusions(path):
    # the coverage build reads the same file, and it is applied again here to data from
    # builds made before an exclusion was added
    rules = []
    for line in path.read_text().splitlines():
        match = re.match(r'coverage_off\s+-file\s+"([^"]+)"(?:\s+-lines\s+(\d+)(?:-(\d+))?)?', line)
        if match:
            first = int(match.group(2)) if match.group(2) else None
            last = int(match.group(3) or match.group(2)) if match.group(2) else None
            rules.append((match.group(1), first, last))
    return rules


def excluded(fields, rules):
    if fields.get("t") not in ("line", "branch"):
        return False
    name = fields.get("f", "")
    line = int(fields.get("l", "0"))
    return any(fnmatch.fnmatch(name, pattern) and (first is None or first <= line <= last)
               for pattern, first, last in rules)


def declared_points(folder):
    # a point of a module that no bench elaborated is missing from the data, and still missed
    points = set()
    for path in sorted(folder.glob("*.sv")):
        text = path.read_text()
        module = re.search(r"^module\s+(\w+)", text, re.M)
        for label in re.findall(r"^\s*(\w+)\s*:\s*\n\s*cover\s+property", text, re.M):
            points.add(f"{module.group(1)}.{label}")
    return points


def normalize(source, target, rules):
    # Instance paths and point numbers differ between benches and parameter sets, so they are
    # dropped and every point is keyed by its place in the source.
    lines = []
    for line in source.read_text(errors="replace").splitlines():
        if line.startswith("C '"):
            if excluded(dict(FIELD.findall(line)), rules):
                continue
            line = re.sub(r"\x01(h|n)\x02[^\x01']*", "", line)
            line = re.sub(r"(\x01page\x02v_\w+/\w+?)__\w*", r"\1", line)
        lines.append(line)
    target.write_text("\n".join(lines) + "\n")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("data", help="folder with one data folder per bench")
    options = parser.parse_args()

    data = (ROOT / options.data).resolve()
    suite = data / "suite.txt"
    if not suite.exists():
        print("coverage: no data from a whole-suite run, run make test first")
        print("0 passed, 1 failed")
        return 1
    benches = suite.read_text().split()
    rules = read_exclusions(ROOT / "dv" / "cover" / "cover.vlt")
    merged_dir = data / "merged"
    merged_dir.mkdir(exist_ok=True)
    for old in merged_dir.glob("*.dat"):
        old.unlink()

    inputs = []
    for bench in benches:
        files = sorted((data / bench).glob("*.dat"))
        if not files:
            print(f"coverage: bench {bench} wrote no data")
        for path in files:
            target = merged_dir / f"{bench}__{path.name}"
            normalize(path, target, rules)
            inputs.append(str(target))
    if not inputs:
        print("0 passed, 1 failed")
        return 1

    merged = data / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged), *inputs], check=True)
    summary = subprocess.run(
        ["verilator_coverage", "--annotate", str(data / "annotated"), str(merged)],
        check=True, capture_output=True, text=True).stdout
    print("verilator_coverage summary of the merged data:")
    for line in summary.splitlines():
        if re.match(r"\s+(line|branch|user)\s+:", line):
            print(line)

    # line and branch points of the design, by file
    per_file = collections.defaultdict(lambda: [0, 0, 0, 0])
    outside = set()
    cover = collections.Counter()
    for fields, count in parse(merged):
        kind = fields.get("t")
        name = fields.get("f", "")
        if kind == "user":
            module = fields.get("page", "").partition("/")[2]
            cover[f"{module}.{fields.get('o')}"] += count
            continue
        if kind not in ("line", "branch"):
            continue
        if not name.startswith("rtl/") or name.endswith("_checker.sv"):
            outside.add(name)
            continue
        slot = 0 if kind == "line" else 2
        per_file[name][slot] += count > 0
        per_file[name][slot + 1] += 1

    for name in sorted(outside):
        print(f"coverage: points outside the design left out, in {name}")

    per_unit = collections.defaultdict(lambda: [0, 0, 0, 0])
    total = [0, 0, 0, 0]
    for name, counts in per_file.items():
        unit = name.split("/")[1]
        for index in range(4):
            per_unit[unit][index] += counts[index]
            total[index] += counts[index]

    def row(label, counts):
        line_hit, line_all, branch_hit, branch_all = counts
        return (f"{label:<42} {line_hit:>5}/{line_all:<5} {percent(line_hit, line_all):5.1f}%"
                f" {branch_hit:>5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}%")

    print()
    print(f"{'unit':<42} {'lines':>18} {'branches':>18}")
    for unit in sorted(per_unit):
        print(row(unit, per_unit[unit]))
    print(row("overall", total))

    print()
    print("least covered files:")
    ranked = sorted(per_file.items(), key=lambda item: (percent(item[1][0], item[1][1])
                                                        + percent(item[1][2], item[1][3])))
    for name, counts in ranked[:10]:
        print(row(name, counts))

    # packages, interfaces and pure wiring have no points, and a unit no bench builds has none
    silent = [str(path.relative_to(ROOT)) for path in sorted((ROOT / "rtl").glob("*/*.sv"))
              if str(path.relative_to(ROOT)) not in per_file
              and not path.name.endswith("_checker.sv")]
    print()
    print("files without points: " + (" ".join(silent) if silent else "none"))

    passed = failed = 0
    print()
    for label, hit, points in (("line", total[0], total[1]), ("branch", total[2], total[3])):
        ok = points > 0 and percent(hit, points) >= TARGET
        print(f"{'PASS' if ok else 'FAIL'} {label} coverage {percent(hit, points):.1f}%"
              f" against {TARGET:.0f}%")
        passed += ok
        failed += not ok

    for name in declared_points(ROOT / "dv" / "cover"):
        cover.setdefault(name, 0)
    known = read_known(ROOT / "dv" / "cover" / "known_misses.txt")
    print()
    for name in sorted(cover):
        ok = cover[name] > 0
        if not ok and name in known:
            print(f"KNOWN {name}: missed, {known[name]}")
            continue
        print(f"{'HIT ' if ok else 'MISS'} {name} ({cover[name]})")
        passed += ok
        failed += not ok
    if not cover:
        print("coverage: no cover points in the data")
        failed += 1

    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
