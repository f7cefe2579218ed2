#!/usr/bin/env python3
import argparse
import concurrent.futures
import importlib.util
import os
import pathlib
import re
import shutil
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parents[2]
TABLE = ROOT / "dv" / "mutants" / "mutants.tsv"
WAIVED = ROOT / "dv" / "mutants" / "waived.tsv"
EQUIV = ROOT / "dv" / "mutants" / "equiv"
CONTROLS = EQUIV / "controls.tsv"
RELATIVE = re.compile(r"(?<![^\s:])\.\.(?:/[^\s\\]*)?")

# benches whose build takes minutes go first, so they overlap the short ones
SLOW_BENCHES = ["top", "egress", "router"]

SYSTEM_KILLS = ["threw signal 9", "Killed signal terminated", "virtual memory exhausted",
                "Cannot allocate memory"]


def load(path):
    if not path.exists():
        return []
    return [line.split("\t") for line in path.read_text().splitlines()
            if line and not line.startswith("#") and not line.startswith("id\t")]


def bench_of(row):
    return row[6].split("/")[0]


def locate(lines, row):
    # the line that holds exactly the old text, nearest the recorded one
    recorded = int(row[2]) - 1
    matches = [index for index, text in enumerate(lines) if text.strip() == row[4]]
    if not matches:
        return None
    return min(matches, key=lambda candidate: abs(candidate - recorded))


def apply(copy, row):
    target = copy / row[1]
    if not target.exists():
        return "line gone: file removed"
    lines = target.read_text().splitlines(keepends=True)
    recorded = int(row[2]) - 1
    index = locate(lines, row)
    if index is None:
        return "line gone: old text not in file"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row[5] + "\n"
    target.write_text("".join(lines))
    if index != recorded:
        return f"moved to line {index + 1}"
    return ""


def load_runner(copy, name):
    # the copy's own test runner, so the mutant is built and run exactly like the product
    spec = importlib.util.spec_from_file_location(f"run_tests_{name}", copy / "dv" / "run_tests.py")
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module


def file_list(tree, list_file):
    # the design's file list with every path made absolute inside tree
    entries = []
    for line in (tree / list_file).read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith("//"):
            continue
        if words[0] == "-f":
            entries += file_list(tree, words[1])
        elif words[0].startswith(("-", "+")):
            entries.append(line.strip())
        else:
            entries.append(str(tree / words[0]))
    return entries


def prove_one(row, place, copy, jobs, eqy_timeout):
    # rows shown equivalent by eqy are proved again instead of simulated
    name = row[0]
    for side, tree in (("gold", ROOT), ("gate", copy)):
        (place / f"{side}.f").write_text("\n".join(file_list(tree, "rtl/phk.f")) + "\n")
    started = time.time()
    try:
        result = subprocess.run(["eqy", "-f", "-j", str(jobs), "-d", "eqy",
                                 str(EQUIV / f"{name}.eqy")], cwd=place,
                                capture_output=True, text=True, timeout=eqy_timeout,
                                stdin=subprocess.DEVNULL)
        output = result.stdout + result.stderr
        proved = result.returncode == 0 and "Successfully proved designs equivalent" in output
    except subprocess.TimeoutExpired:
        output, proved = "wall-clock time-out\n", False
    (place / "eqy.log").write_text(output)
    outcome = "proved equivalent" if proved else "equivalence not proved"
    return name, outcome, f"by eqy, see {(place / 'eqy.log').relative_to(ROOT)}", \
        time.time() - started


def run_sby(name, place, gate, limit):
    """Run the miter of proof name with gate as the mutated module, and return its sby status.

    The mutated file keeps its module under the name with _gate added, so the miter can hold
    it beside the product's module.
    """
    module = pathlib.Path(gate[0]).stem
    place.mkdir(parents=True, exist_ok=True)
    (place / "gate.sv").write_text(re.sub(rf"^module {module}\b", f"module {module}_gate",
                                          gate[1], count=1, flags=re.MULTILINE))
    try:
        result = subprocess.run(["sby", "-f", "-d", "sby", str(EQUIV / f"{name}.sby")],
                                cwd=place, env=dict(os.environ, PHK_ROOT=str(ROOT)),
                                capture_output=True, text=True, timeout=limit,
                                stdin=subprocess.DEVNULL)
        output = result.stdout + result.stderr
        found = re.findall(r"DONE \(([A-Z]+)", output)
        status = found[-1] if found else "ERROR"
    except subprocess.TimeoutExpired:
        output, status = "wall-clock time-out\n", "TIMEOUT"
    (place / "sby.log").write_text(output)
    return status


def prove_sby(row, place, copy, limit):
    """Prove a row equivalent with its SymbiYosys miter, and check that the miter rejects
    every control of the row, a copy with a real difference in the same file.

    A proof whose controls pass as well cannot see a difference, so it proves nothing.
    """
    name = row[0]
    started = time.time()
    status = run_sby(name, place / "proof", (row[1], (copy / row[1]).read_text()), limit)
    caught, escaped = [], []
    for control in [line for line in load(CONTROLS) if line[6] == name]:
        text = (ROOT / control[1]).read_text()
        lines = text.splitlines(keepends=True)
        index = locate(lines, control)
        if control[1] != row[1] or index is None:
            escaped.append(f"{control[0]} (not applied)")
            continue
        indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + control[5] + "\n"
        verdict = run_sby(name, place / control[0], (row[1], "".join(lines)), limit)
        (caught if verdict == "FAIL" else escaped).append(f"{control[0]} ({verdict})")
    proved = status == "PASS" and caught and not escaped
    outcome = "proved equivalent" if proved else "equivalence not proved"
    detail = f"by SymbiYosys ({status}), controls failing as they must: {' '.join(caught) or 'none'}"
    if escaped:
        detail += f", controls not failing: {' '.join(escaped)}"
    return name, outcome, f"{detail}, see {place.relative_to(ROOT)}", time.time() - started


def in_tile_only(copy, bench, path):
    # a file compiled into the tile library and not into the fabric around it
    target = str(copy / path)
    return (target in file_list(copy, f"dv/{bench}/tile.f")
            and target not in file_list(copy, f"dv/{bench}/files.f"))


class Product:
    """The product's verdict on a test that killed a mutant.

    A kill counts only where the product passes the same test. The verdicts of the test step
    are read from its tally, and a test missing there is run on a product build of its own.
    """

    def __init__(self, tally, build, jobs, timeout, bases):
        self.passed = set()
        if tally.exists():
            for line in tally.read_text(errors="replace").splitlines():
                words = line.split()
                if len(words) >= 2 and words[0] == "PASS":
                    self.passed.add(words[1])
        self.build_dir = build / "product"
        self.jobs = jobs
        self.timeout = timeout
        self.bases = bases
        self.lock = threading.Lock()
        self.builds = {}
        self.runs = {}

    def once(self, table, key, work):
        # Rows run in threads, so a build or test is claimed under the lock and the others
        # wait for its result. Two runs of one test would also write the same log.
        with self.lock:
            future = table.get(key)
            owner = future is None
            if owner:
                future = table[key] = concurrent.futures.Future()
        if owner:
            try:
                future.set_result(work())
            except Exception as error:
                future.set_exception(error)
        return future.result()

    def bench_dir(self, bench):
        if bench in self.bases:
            return self.bases[bench].result()

        def build():
            runner = load_runner(ROOT, "product")
            built, _ = runner.build(bench, self.build_dir, self.jobs, None)
            return (self.build_dir / bench) if built else None
        return self.once(self.builds, bench, build)

    def passes(self, bench, test, args):
        name = f"{bench}/{test}"
        if name in self.passed:
            return True, "passed in the test step"

        def run():
            place = self.bench_dir(bench)
            if place is None:
                return False, "the product bench did not build"
            runner = load_runner(ROOT, "product")
            passed, wall_limit, _, _ = runner.run(bench, test, args, place.parent, self.timeout,
                                                  None)
            return passed, ("passed on the product" if passed else
                            "wall-clock time-out on the product" if wall_limit else
                            "fails on the product")
        return self.once(self.runs, name, run)


def build_base(bench, build, jobs):
    # the product's own bench, whose fabric objects every tile mutant of the bench relinks
    runner = load_runner(ROOT, "product")
    built, log = runner.build(bench, build / "base", jobs, None)
    return (build / "base" / bench) if built else None


def anchor_paths(obj, base):
    """Make the relative source paths of the copied makefiles absolute, as seen from base.

    Verilator names the testbench C++ sources relative to its output folder, and the mutant's
    folder sits at another depth, so make would not find them from there.
    """
    for path in [*obj.glob("*.mk"), *obj.glob("*.d")]:
        text = path.read_text()
        fixed = RELATIVE.sub(lambda match: os.path.normpath(base / match.group(0)), text)
        if fixed != text:
            path.write_text(fixed)


def relink(runner, bench, sim, base_build, jobs):
    """Build the mutated tile library and link it with the fabric objects of the product bench.

    The fabric is compiled again over the mutated library only when the product bench did not
    build or the mutated wrapper differs from the product's, so the tile is built once either way.
    """
    obj = sim / bench
    obj.mkdir(parents=True, exist_ok=True)
    log = obj / "build.log"
    with log.open("w") as handle:
        library = runner.build_tile(bench, obj, jobs, None, handle)
        if library is None:
            return False, log
        wrapper, archive = library
        base = base_build.result()
        if base is None:
            handle.write("the product bench did not build, so the fabric is built again\n")
        elif pathlib.Path(wrapper).read_text() != (base / "tile" / "phk_node.sv").read_text():
            handle.write("the mutated wrapper differs, so the fabric is built again\n")
            base = None
    if base is None:
        return runner.build(bench, sim, jobs, None, library)

    with log.open("a") as handle:
        shutil.copytree(base, obj, dirs_exist_ok=True,
                        ignore=shutil.ignore_patterns("tile", "*.log", f"V{bench}"))
        anchor_paths(obj, base)
        handle.write("the mutated tile is linked with the fabric objects of the product bench\n")
        handle.flush()
        result = subprocess.run(["make", "-C", str(obj), "-f", f"Vtb_{bench}.mk", f"V{bench}",
                                 f"VM_USER_LDLIBS={archive}"],
                                stdout=handle, stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL)
    return result.returncode == 0, log


def run_one(row, build, jobs, timeout, eqy_timeout, keep, bases, product):
    name = row[0]
    bench = bench_of(row)
    named = row[6].split("/", 1)[1] if "/" in row[6] else None
    place = build / name
    copy = place / "tree"
    if place.exists():
        shutil.rmtree(place)
    shutil.copytree(ROOT, copy, ignore=shutil.ignore_patterns("build", ".git"))
    note = apply(copy, row)
    if note.startswith("line gone"):
        return name, "line gone", note, 0.0
    if (EQUIV / f"{name}.eqy").exists():
        return prove_one(row, place, copy, jobs, eqy_timeout)
    if (EQUIV / f"{name}.sby").exists():
        return prove_sby(row, place, copy, eqy_timeout)

    runner = load_runner(copy, name)
    started = time.time()
    tile_only = bench in bases and in_tile_only(copy, bench, row[1])
    for _ in range(2):
        if tile_only:
            built, log = relink(runner, bench, place / "sim", bases[bench], jobs)
        else:
            built, log = runner.build(bench, place / "sim", jobs, None)
        shutil.copy(log, place / "build.log")
        # a compiler killed by the machine says nothing about the mutant, so it is tried again
        killed_by_system = any(sign in log.read_text(errors="replace") for sign in SYSTEM_KILLS)
        if built or not killed_by_system:
            break
    if not built:
        outcome = "build killed by the system" if killed_by_system else "build error"
        return name, outcome, f"see {(place / 'build.log').relative_to(ROOT)}", \
            time.time() - started

    # named test first, then the rest of the bench until one fails
    known = runner.read_known(copy / "dv" / "known_failures.txt")
    tests = [test for test in runner.read_tests(bench) if f"{bench}/{test[0]}" not in known]
    tests.sort(key=lambda test: test[0] != named)
    outcome, detail = "survived", f"{len(tests)} tests passed"
    timed_out = []
    for test, args in tests:
        passed, wall_limit, _, log = runner.run(bench, test, args, place / "sim", timeout, None)
        shutil.copy(log, place / f"{test}.log")
        if wall_limit:
            timed_out.append(test)
            continue
        if not passed:
            confirmed, verdict = product.passes(bench, test, args)
            outcome = "killed" if confirmed else "test not passed by the product"
            detail = f"by {bench}/{test}"
            if named and test != named:
                detail += f", not by the named {bench}/{named}"
            detail += f", which {verdict}"
            break
    if outcome != "killed" and timed_out:
        detail += f", wall-clock time-out in {' '.join(timed_out)}"
    if note:
        detail += f", {note}"
    if not keep:
        shutil.rmtree(copy)
        shutil.rmtree(place / "sim")
    return name, outcome, detail, time.time() - started


def check(rows):
    # every row's old text on its recorded line, without building anything
    stale = 0
    for row in rows:
        target = ROOT / row[1]
        lines = target.read_text().splitlines() if target.exists() else []
        index = locate(lines, row)
        copies = sum(text.strip() == row[4] for text in lines)
        if index is None:
            verdict = "line gone"
        elif index != int(row[2]) - 1:
            verdict = f"moved from line {row[2]} to line {index + 1}"
        else:
            verdict = f"on line {row[2]}"
        if copies > 1:
            verdict += f", old text on {copies} lines"
        stale += not verdict.startswith("on line")
        print(f"{row[0]}: {verdict}")
    print(f"{len(rows) - stale} rows in place, {stale} to update")
    return 0 if stale == 0 else 1


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build/mutants")
    parser.add_argument("--bench", action="append", help="only rows of these benches")
    parser.add_argument("--row", action="append", help="only these rows")
    parser.add_argument("--parallel", type=int, default=4, help="rows at once")
    parser.add_argument("--jobs", type=int, default=2, help="compile jobs per row")
    parser.add_argument("--timeout", type=int, default=600, help="wall-clock limit per test")
    parser.add_argument("--eqy-timeout", type=int, default=2400,
                        help="wall-clock limit per equivalence proof or control")
    parser.add_argument("--keep", action="store_true", help="keep the mutated copies")
    parser.add_argument("--check", action="store_true",
                        help="only check that each row's old text is on its recorded line")
    parser.add_argument("--tally", default="build/sim/tally.txt",
                        help="test step tally whose PASS lines stand for the product's verdicts")
    options = parser.parse_args()

    build = (ROOT / options.build).resolve()
    build.mkdir(parents=True, exist_ok=True)
    waived = {row[0]: row[1] for row in load(WAIVED)}
    rows = [row for row in load(TABLE)
            if (not options.bench or bench_of(row) in options.bench)
            and (not options.row or row[0] in options.row)]
    if not rows:
        print("no mutant rows selected")
        return 1
    if options.check:
        return check(rows)
    if options.row:
        rows.sort(key=lambda row: options.row.index(row[0]))
    else:
        rows.sort(key=lambda row: SLOW_BENCHES.index(bench_of(row))
                  if bench_of(row) in SLOW_BENCHES else len(SLOW_BENCHES))

    started = time.time()
    outcomes = {}
    library_benches = sorted({bench_of(row) for row in rows
                              if (ROOT / "dv" / bench_of(row) / "tile.f").exists()})
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, len(library_benches))) as builder, \
            concurrent.futures.ThreadPoolExecutor(max_workers=options.parallel) as pool:
        bases = {bench: builder.submit(build_base, bench, build, options.jobs)
                 for bench in library_benches}
        product = Product(ROOT / options.tally, build, options.jobs, options.timeout, bases)
        futures = [pool.submit(run_one, row, build, options.jobs, options.timeout,
                               options.eqy_timeout, options.keep, bases, product)
                   for row in rows]
        for future in concurrent.futures.as_completed(futures):
            name, outcome, detail, seconds = future.result()
            outcomes[name] = outcome
            print(f"{name}: {outcome} {detail} ({seconds:.0f} s)", flush=True)

    killed = sum(outcome == "killed" for outcome in outcomes.values())
    failed = sorted(name for name, outcome in outcomes.items()
                    if outcome != "killed" and name not in waived)
    failed += sorted(name for name, outcome in outcomes.items()
                     if name in waived and outcome == "equivalence not proved")
    for name in sorted(set(outcomes) & set(waived)):
        if outcomes[name] == "killed":
            print(f"{name}: killed although waived, the waiver can go")
        else:
            print(f"{name}: waived, {waived[name]}")
    if len(waived) > 2:
        print(f"{len(waived)} rows waived ({' '.join(sorted(waived))}), more than the two the "
              "specification allows")
    print(f"mutant rows took {time.time() - started:.0f} s with {options.parallel} at once")
    print(f"{killed} passed, {len(failed)} failed")
    return 0 if not failed else 1


if __name__ == "__main__":
    sys.exit(main())
