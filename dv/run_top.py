#!/usr/bin/env python3
# Top-level cocotb runner

import argparse
import concurrent.futures
import copy
import os
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(ROOT / "dv"))

import cocotb_tools.runner  # noqa: E402
from cocotb_tools.runner import get_runner  # noqa: E402

TEST_DIR = ROOT / "dv" / "tests"
SUITE = "top"
KNOWN_FAILURES = ROOT / "dv" / "known_failures.txt"
BUILD_ARGS = ["--assert", "-Wno-fatal", "--x-initial", "unique", "--x-assign", "unique",
              "-Wno-MULTIDRIVEN", "-O2"]
# Verilator 5.052 records if/else branches with its line coverage
COVERAGE_ARGS = ["--coverage-line"]
# Signals that the testbench reaches through VPI: the ports of mkb_top and the RAM models, whose error
# injection, write port and storage the error tests use. The runner's own --public-flat-rw makes every
# signal writable from VPI, so Verilator evaluates most of the design again at every input change, and
# the tests took 1.6 to 1.9 times the CPU time. A test that reaches another signal must add it here.
PUBLIC_SIGNALS = (("mkb_top", ("clk", "rst_n", "s_*", "m_*", "link_up_*", "hot_reset_*")),
                  ("mkb_ram_1r1w", ("*",)),
                  ("mkb_ram_1rw", ("*",)))
# Tests of 14 s of CPU time or more, longest first. They start ahead of the others, so that the run
# ends on short tests and no core waits for a long one that started last.
LONG_TESTS = ("test_reset_doorbell_sweep", "test_reset_one_cycle_doorbell", "test_reset_error_sweep",
              "test_read_waits_for_tags", "test_completion_meets_timeout", "test_walk_hot_reset", "test_soak",
              "test_timeout_window_all_ones", "test_contain_random", "test_read_random", "test_quarantine_tag_reuse",
              "test_hot_reset_pulse_beat", "test_port_down_in_stall", "test_read_throughput", "test_aer_advisory",
              "test_requester_down_after_reads_complete", "test_read_errors",
              "test_quarantine_completion_before_end", "test_signaled_system_error", "test_timeout_load_all_ones",
              "test_timeout_load_abort", "test_timeout_behind_held_credits",
              "test_timeout_settings_all_ones", "test_error_log_headers", "test_timeout_settings_abort",
              "test_doorbell_race", "test_read_starvation", "test_originator_down_timeout",
              "test_same_register", "test_lut_rewrite", "test_posted_random", "test_write_throughput_with_reads",
              "test_read_latency", "test_port_ready_patterns", "test_aer_ur_reporting", "test_hot_reset_init_valid",
              "test_rearm_mid_cut", "test_reset_link_up_credits", "test_reset_link_up_one_down",
              "test_reset_error_edge", "test_reset_doorbell_in_flight", "test_reset_reads_in_flight",
              "test_reset_write_mid_packet", "test_reset_one_cycle_errors", "test_reset_one_cycle_reads",
              "test_reset_idle_random", "test_reset_idle_backpressure", "test_reset_transmit_idle")


def read_file_list(path):
    """Expand a Verilator file list into sources and options, paths relative to the repository."""
    sources, options = [], []
    tokens = []
    for line in path.read_text().splitlines():
        tokens += line.split("//")[0].split()
    index = 0
    while index < len(tokens):
        token = tokens[index]
        if token in ("-f", "-F") and index + 1 < len(tokens):
            more_sources, more_options = read_file_list(ROOT / tokens[index + 1])
            sources += more_sources
            options += more_options
            index += 2
            continue
        if token.startswith("-I"):
            options.append("-I" + str(ROOT / token[2:]))
        elif token.startswith("+incdir+"):
            options.append("+incdir+" + str(ROOT / token[len("+incdir+"):]))
        elif token.startswith(("-", "+")):
            options.append(token)
        else:
            sources.append(str(ROOT / token))
        index += 1
    return sources, options


def list_tests(module_path):
    text = module_path.read_text()
    names = []
    lines = text.splitlines()
    for number, line in enumerate(lines):
        if line.startswith("@cocotb.test") and number + 1 < len(lines):
            following = lines[number + 1]
            if following.startswith("async def "):
                names.append(following[len("async def "):].split("(")[0])
    return names


def collect_tests(modules):
    """Map every test name to its module; a name may appear in one module only."""
    owner = {}
    for module in modules:
        for name in list_tests(module):
            if name in owner:
                raise ValueError("%s is defined in both %s and %s" % (name, owner[name].name, module.name))
            owner[name] = module
    return owner


def suite_name(test):
    """Name a test as the known-failure list does (top/scratchpads for test_scratchpads)."""
    short = test[len("test_"):] if test.startswith("test_") else test
    return "%s/%s" % (SUITE, short)


def read_known_failures(path):
    """Map suite names to reasons; a line is the name, white space and the reason."""
    known = {}
    if not path.exists():
        return known
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        parts = line.split(None, 1)
        if len(parts) < 2:
            raise ValueError("%s:%d: a known failure needs a reason" % (path, number))
        known[parts[0]] = parts[1].strip()
    return known


def count_processor_time(runner, spent):
    """Run the runner's commands so that each adds the CPU seconds of its process tree to spent."""
    def execute(commands, cwd, stdout=None):
        for command in commands:
            process = subprocess.Popen(command, cwd=cwd, env=runner.env, stdout=stdout,
                                       stderr=None if stdout is None else subprocess.STDOUT)
            _, status, usage = os.wait4(process.pid, 0)
            process.returncode = os.waitstatus_to_exitcode(status)
            spent.append(usage.ru_utime + usage.ru_stime)
            if process.returncode != 0:
                raise RuntimeError("Command failed with return code: %d" % process.returncode)
    runner._execute_cmds = execute


def limit_public(runner, build_dir):
    """Make only PUBLIC_SIGNALS visible to VPI, in place of the runner's --public-flat-rw."""
    control = Path(build_dir) / "public.vlt"
    control.parent.mkdir(parents=True, exist_ok=True)
    lines = ["`verilator_config"]
    for module, patterns in PUBLIC_SIGNALS:
        lines += ['public_flat_rw -module "%s" -var "%s"' % (module, pattern) for pattern in patterns]
    text = "\n".join(lines) + "\n"
    if not control.exists() or control.read_text() != text:
        control.write_text(text)
    commands = runner._build_command

    def narrowed():
        listed = commands()
        listed[0] = [item for item in listed[0] if item != "--public-flat-rw"] + [str(control)]
        return listed
    runner._build_command = narrowed


def build(build_dir, sources, options, verbose, coverage=False):
    """Build once and return the runner, copied per test below."""
    # Compile with as many jobs as the machine share allows, at most the runner's default of four
    cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("MKB_JOBS", 0)) or min(
        4, len(os.sched_getaffinity(0)))
    runner = get_runner("verilator")
    extra = COVERAGE_ARGS if coverage else []
    spent = []
    count_processor_time(runner, spent)
    limit_public(runner, build_dir)

    # Compile the counting build at -O1, which takes about half the time of the default -Os. At -O0 the
    # tests ran about seven times slower.
    if coverage:
        os.environ["MAKEFLAGS"] = (os.environ.get("MAKEFLAGS", "") + " OPT_FAST=-O1").strip()
    runner.build(sources=sources, includes=[str(ROOT / "rtl")], hdl_toplevel="mkb_top",
                 build_args=BUILD_ARGS + extra + options, build_dir=build_dir, timescale=("1ns", "1ps"),
                 always=False, verbose=verbose, log_file=str(Path(build_dir) / "build.log"))
    print("built mkb_top in %.0f s of CPU time" % sum(spent), flush=True)
    return runner


def run_one(built, build_dir, module, name, seed, verbose, keep_going, coverage=False):
    test_dir = Path(build_dir).resolve() / "run" / name
    test_dir.mkdir(parents=True, exist_ok=True)
    results = test_dir / "results.xml"
    coverage_file = test_dir / "coverage.dat"
    for stale in (results, coverage_file, test_dir / "fcov.json"):
        if stale.exists():
            stale.unlink()
    log_file = test_dir / "sim.log"
    runner = copy.copy(built)
    spent = []
    count_processor_time(runner, spent)
    started = time.time()
    try:
        runner.test(test_module=module.stem, hdl_toplevel="mkb_top", testcase=name,
                    build_dir=build_dir, test_dir=test_dir, results_xml=str(results),
                    plusargs=["+verilator+rand+reset+2", "+verilator+seed+%d" % seed],
                    extra_env={"MKB_SEED": str(seed), "MKB_SOFT_CHECKS": "1" if keep_going else "0", "PYTHONPATH": os.pathsep.join(
                        [str(ROOT / "dv"), str(module.parent), os.environ.get("PYTHONPATH", "")])},
                    timescale=("1ns", "1ps"), seed=seed, log_file=str(log_file), verbose=verbose)
    except SystemExit:
        pass
    except Exception as error:  # the simulator may stop on a failed assertion
        print("%s: runner error %s" % (name, error), flush=True)
    elapsed = time.time() - started
    result = parse_results(results, name)
    if coverage and result == "passed" and not coverage_file.exists():
        result = "no coverage data"
    return name, result, elapsed, sum(spent), log_file


def parse_results(path, name):
    if not path.exists():
        return "not run"
    tree = ElementTree.parse(path)
    for case in tree.iter("testcase"):
        if case.get("name") != name:
            continue
        if case.find("failure") is not None or case.find("error") is not None:
            return "failed"
        if case.find("skipped") is not None:
            return "skipped"
        return "passed"
    return "not run"


def measured_lines(log_file):
    """The MEASURED lines a test wrote to its log."""
    try:
        text = Path(log_file).read_text(errors="replace")
    except OSError:
        return []
    return [line[line.index("MEASURED"):].strip() for line in text.splitlines() if "MEASURED" in line]


def main():
    parser = argparse.ArgumentParser(description="Build and run the top-level tests.")
    parser.add_argument("tests", nargs="*", help="test names, as test_x or top/x (default: all)")
    parser.add_argument("--build-dir", "--build", dest="build_dir", default=str(ROOT / "build" / "verif" / "top"))
    parser.add_argument("--file-list", action="append", default=None,
                        help="Verilator file lists (default: rtl/mkb.f and rtl/sva.f)")
    parser.add_argument("--module", action="append", default=None,
                        help="test module file, given once per module (default: every dv/tests/test_*.py)")
    parser.add_argument("--known-failures", default=str(KNOWN_FAILURES),
                        help="list of tests expected to fail, one 'top/<name>  <reason>' per line")
    parser.add_argument("--skip-list", default=None,
                        help="tests left out when no test is named, one 'top/<name>  <reason>' per line")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("MKB_JOBS", 0)) or len(os.sched_getaffinity(0)) or 2)
    parser.add_argument("--keep-going", action="store_true",
                        help="log every mismatch of a test instead of stopping at the first (it still fails)")
    parser.add_argument("--coverage", action="store_true",
                        help="build with line and branch coverage, each test writes coverage.dat in its run folder")
    parser.add_argument("--list", action="store_true", help="print the tests that the run would take and stop")
    parser.add_argument("--verbose", action="store_true")
    args = parser.parse_args()

    file_lists = args.file_list or [str(ROOT / "rtl" / "mkb.f"), str(ROOT / "rtl" / "sva.f")]
    sources, options = [], []
    for item in file_lists:
        path = Path(item)
        if not path.exists():
            print("file list %s is missing, nothing can run" % path, flush=True)
            print("0 passed, 1 failed")
            return 1
        more_sources, more_options = read_file_list(path)
        sources += more_sources
        options += more_options

    # Read the known failures before building, so a broken list stops the run early
    try:
        known = read_known_failures(Path(args.known_failures))
    except ValueError as error:
        print(str(error), flush=True)
        print("0 passed, 1 failed")
        return 1

    # Find the tests of every module
    modules = [Path(item).resolve() for item in args.module] if args.module else sorted(TEST_DIR.glob("test_*.py"))
    try:
        owner = collect_tests(modules)
    except (OSError, ValueError) as error:
        print(str(error), flush=True)
        print("0 passed, 1 failed")
        return 1
    counts = [(module.stem, list(owner.values()).count(module)) for module in modules]
    if not args.list:
        print("test modules: %s" % ", ".join("%s (%d tests)" % item for item in counts if item[1]), flush=True)
    args.build_dir = str(Path(args.build_dir).resolve())
    names = [("test_" + test[len(SUITE) + 1:]) if test.startswith(SUITE + "/") else test
             for test in args.tests] or list(owner)
    unknown = [name for name in names if name not in owner]

    # Leave out the listed tests of a whole-suite run, and say which
    if args.skip_list and not args.tests:
        try:
            skipped = read_known_failures(Path(args.skip_list))
        except (OSError, ValueError) as error:
            print(str(error), flush=True)
            print("0 passed, 1 failed")
            return 1
        missing = [label for label in skipped if ("test_" + label[len(SUITE) + 1:]) not in owner]
        unknown += missing
        names = [name for name in names if suite_name(name) not in skipped]
        for label in sorted(skipped):
            if not args.list:
                print("left out of this run  %-30s %s" % (label, skipped[label]), flush=True)
    if unknown:
        print("no such test: %s" % ", ".join(unknown), flush=True)
        print("0 passed, %d failed" % len(names))
        return 1
    if args.list:
        print("\n".join(names))
        return 0
    names.sort(key=lambda name: LONG_TESTS.index(name) if name in LONG_TESTS else len(LONG_TESTS))
    for module in modules:
        sys.path.insert(0, str(module.parent))
    print("building mkb_top in %s" % args.build_dir, flush=True)
    try:
        built = build(args.build_dir, sources, options, args.verbose, args.coverage)
    except BaseException as error:
        print("build failed: %s (see %s/build.log)" % (error, args.build_dir), flush=True)
        print("0 passed, %d failed" % len(names))
        return 1

    # Sort each result against the known-failure list
    passed = failed = 0
    known_failed, unexpected_passes, not_run, measured = [], [], [], []
    print("running %d tests, %d at a time, seed %d" % (len(names), args.jobs, args.seed), flush=True)
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(run_one, built, args.build_dir, owner[name], name, args.seed, args.verbose,
                               args.keep_going, args.coverage)
                   for name in names]
        for future in concurrent.futures.as_completed(futures):
            name, result, elapsed, processor, log_file = future.result()
            label = suite_name(name)
            listed = label in known
            if result == "passed":
                passed += 1
                if listed:
                    unexpected_passes.append(label)
                    result = "passed (unexpected)"
            elif result == "failed" and listed:
                known_failed.append(label)
                result = "failed (known)"
            else:
                failed += 1
                if result != "failed":
                    not_run.append(label)
            print("%-36s %-14s %6.1f s %6.1f s CPU  %s" % (label, result, elapsed, processor, log_file), flush=True)
            measured.extend(measured_lines(log_file))

    # Repeat the measured figures
    for line in measured:
        print(line)

    # Report known failures and unexpected passes apart from the count
    for label in sorted(known_failed):
        print("known failure  %-30s %s" % (label, known[label]))
    for label in sorted(unexpected_passes):
        print("unexpected pass %-29s listed as: %s" % (label, known[label]))
    for label in sorted(not_run):
        print("could not run  %s" % label)
    print("%d passed, %d failed" % (passed, failed))
    print("%d known failures, %d unexpected passes" % (len(known_failed), len(unexpected_passes)))
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
