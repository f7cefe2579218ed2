#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import shlex
import shutil
import signal
import subprocess
import sys
import threading
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
VERILATOR_FLAGS = [
    "--binary", "--timing", "--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style",
    "--x-assign", "unique", "--x-initial", "unique", "-O2",
]
COVERAGE_FLAGS = [
    "--coverage-line", "--coverage-user", "dv/cover/cover.vlt", "-f", "dv/cover/files.f",
]


def read_known(path):
    known = {}
    if path.exists():
        for line in path.read_text().splitlines():
            line = line.strip()
            if line and not line.startswith("#"):
                name, _, reason = line.partition(" ")
                known[name] = reason.strip()
    return known


def read_tests(bench):
    tests = []
    for line in (ROOT / "dv" / bench / "tests.txt").read_text().splitlines():
        line = line.strip()
        if line and not line.startswith("#"):
            words = shlex.split(line)
            tests.append((words[0], words[1:]))
    return tests


def build_tile(bench, obj, jobs, coverage, handle):
    """Build the tile once as a library and return its wrapper and archive.

    Verilator 5.052 compiles a parameterised hierarchical block into the top-level model again,
    so the 8x8 bench makes the library itself and reworks the generated wrapper
    (dv/top8/tile_wrapper.py) so that the fabric can instantiate it unchanged.
    """
    tile = obj / "tile"
    listing = ROOT / "dv" / bench / "tile.f"
    flags = [flag for flag in VERILATOR_FLAGS if flag != "--binary"]
    wrapper = tile / "phk_node.sv"
    commands = [
        ["verilator", *flags, "--cc", "--lib-create", "phk_node", "--top-module", "phk_node",
         "-f", str(listing.relative_to(ROOT)), "-Mdir", str(tile),
         *(COVERAGE_FLAGS if coverage else [])],
        [sys.executable, str(ROOT / "dv" / "top8" / "tile_wrapper.py"), str(wrapper), str(listing),
         str(tile)],
        ["make", "-C", str(tile), "-f", "Vphk_node.mk", "-j", str(jobs)],
    ]
    for command in commands:
        if subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT).returncode:
            return None
    return [str(wrapper), str(tile / "libphk_node.a")]


def build(bench, build_dir, jobs, coverage, library=None):
    """Build a bench, over the given tile library if one was built already."""
    obj = build_dir / bench
    obj.mkdir(parents=True, exist_ok=True)
    extra = ROOT / "dv" / bench / "verilator.flags"
    flags = shlex.split(extra.read_text(), comments=True) if extra.exists() else []
    makefile = ROOT / "dv" / bench / "compile.mk"
    if makefile.exists():
        flags += ["--output-groups", "0", "-MAKEFLAGS", f"-f {makefile}"]
    command = ["verilator", *VERILATOR_FLAGS, *flags, "-f", f"dv/{bench}/files.f",
               "--top-module", f"tb_{bench}", "-Mdir", str(obj), "-o", f"V{bench}",
               "-j", str(jobs)]
    if coverage:
        command += COVERAGE_FLAGS
    log = obj / "build.log"
    with log.open("a" if library else "w") as handle:
        if library is None and (ROOT / "dv" / bench / "tile.f").exists():
            library = build_tile(bench, obj, jobs, coverage, handle)
            if library is None:
                return False, log
        if library:
            # the generated makefile does not list the archive as a prerequisite, so a rebuilt
            # library would not be relinked into an existing binary
            (obj / f"V{bench}").unlink(missing_ok=True)
            command += ["-Werror-USERERROR", *library]
        result = subprocess.run(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT)
    return result.returncode == 0, log


def run(bench, name, args, build_dir, timeout, coverage):
    binary = build_dir / bench / f"V{bench}"
    log = build_dir / bench / f"{name}.log"
    command = [str(binary), "+verilator+rand+reset+2", *args]
    if coverage:
        data = coverage / bench / f"{name}.dat"
        data.unlink(missing_ok=True)
        command.append(f"+verilator+coverage+file+{data}")

    # The simulation writes straight into the log, line buffered, so the log of a test stopped
    # at the wall-clock limit shows how far it ran.
    if shutil.which("stdbuf"):
        command = ["stdbuf", "-oL", "-eL", *command]
    started = time.time()
    with log.open("w") as handle:
        process = subprocess.Popen(command, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            status = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            status = -1
    seconds = time.time() - started
    if status == -1:
        with log.open("a") as handle:
            handle.write(f"\nwall-clock time-out after {seconds:.0f} s\n")
    output = log.read_text(errors="replace")
    passed = (status == 0 and "TEST PASSED" in output and "TEST FAILED" not in output
              and "%Error" not in output)
    return passed, status == -1, seconds, log


def shown(path):
    return os.path.relpath(path, ROOT) if isinstance(path, pathlib.Path) else str(path)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bench", action="append", help="bench folder under dv/")
    parser.add_argument("--test", action="append", help="run only these test names")
    parser.add_argument("--skip", action="append", default=[], help="bench folders to leave out")
    parser.add_argument("--build", default="build/sim")
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=600)
    parser.add_argument("--coverage", help="build with coverage, one data file per test in here")
    options = parser.parse_args()

    build_dir = (ROOT / options.build).resolve()
    coverage = (ROOT / options.coverage).resolve() if options.coverage else None
    whole_suite = coverage and not options.bench and not options.test
    if whole_suite:
        (coverage / "suite.txt").unlink(missing_ok=True)
    benches = options.bench or sorted(
        path.parent.name for path in (ROOT / "dv").glob("*/tests.txt")
        if path.parent.name not in options.skip)
    known = read_known(ROOT / "dv" / "known_failures.txt")
    tally = {"passed": 0, "failed": 0}
    lock = threading.Lock()

    # A callback that raises is only logged by the pool, so the tally is counted first and
    # the log is named by a path that cannot fail outside the tree.
    def report(full, future):
        try:
            ok, timed_out, seconds, log = future.result()
        except Exception as error:
            ok, timed_out, seconds, log = False, False, 0.0, f"runner error {error!r}"
        with lock:
            tally["passed" if ok else "failed"] += 1
            verdict = "PASS" if ok else "TIMEOUT" if timed_out else "FAIL"
            print(f"{verdict} {full} {seconds:.0f} s"
                  + ("" if ok else f", see {shown(log)}"), flush=True)

    # The benches build one at a time, those with their own make rules (the top level) first,
    # and the tests of a bench start as soon as it is built, so they overlap the later builds.
    benches = sorted(benches, key=lambda bench: not (ROOT / "dv" / bench / "compile.mk").exists())
    with concurrent.futures.ThreadPoolExecutor(max_workers=options.jobs) as pool:
        for bench in benches:
            started = time.time()
            ok, log = build(bench, build_dir, options.jobs, coverage)
            if coverage and not options.test:
                shutil.rmtree(coverage / bench, ignore_errors=True)
            if coverage:
                (coverage / bench).mkdir(parents=True, exist_ok=True)
            tests = [test for test in read_tests(bench)
                     if not options.test or test[0] in options.test]
            if not ok:
                with lock:
                    print(f"FAIL {bench}: build failed, see {shown(log)}", flush=True)
                    tally["failed"] += len(tests)
                continue
            with lock:
                print(f"built {bench} in {time.time() - started:.0f} s", flush=True)
            for name, args in tests:
                full = f"{bench}/{name}"
                if full in known:
                    with lock:
                        print(f"KNOWN {full}: not run, {known[full]}", flush=True)
                    continue
                future = pool.submit(run, bench, name, args, build_dir, options.timeout, coverage)
                future.add_done_callback(lambda done, full=full: report(full, done))

    passed, failed = tally["passed"], tally["failed"]
    print(f"{passed} passed, {failed} failed")
    if whole_suite:
        (coverage / "suite.txt").write_text("".join(f"{bench}\n" for bench in benches))
    return 0 if failed == 0 and passed > 0 else 1


if __name__ == "__main__":
    sys.exit(main())
