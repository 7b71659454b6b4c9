#!/usr/bin/env python3
"""Top-level test modules under Verilator with coverage, for make coverage."""
import argparse
import json
import os
import shutil
import subprocess
import sys
import threading
from pathlib import Path

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv"))
from jobs import Pool, Slots, run_timed  # noqa: E402
COVER_SOURCE = ROOT / "dv/coverage/ep_bc_cover.sv"
CONTROL_FILE = ROOT / "dv/coverage/verilator.vlt"
TEST_PATHS = [ROOT / "dv/tb", ROOT / "dv/tests", ROOT / "dv/unit"]
MODULE_TIMEOUT_S = 1800

BUILD_ARGS = [
    "--coverage-line", "--coverage-user", "--assert", "--timing",
    "--timescale", "1ns/1ps",
    "--x-assign", "unique", "--x-initial", "unique",
    # Verilator queries its assertion control before every assertion it
    # evaluates, out of line; at -O2 with link-time optimization the query
    # is mostly inlined, and an idle clock costs about a third less
    "-CFLAGS", "-O2 -flto=1", "-LDFLAGS", "-O2 -flto=1",
    # the rtl is linted by its own target; here warnings are reported, not fatal
    "-Wno-fatal",
]


def read_modules(path):
    """Lines of 'test_module toplevel filelist'."""
    modules = []
    for line in Path(path).read_text().splitlines():
        fields = line.split()
        if len(fields) == 3:
            modules.append(tuple(fields))
    if not modules:
        raise SystemExit(f"no test modules listed in {path}")
    return modules


def flatten(filelist, relative_to=None):
    """Verilator arguments for a file list as the team's simulator reads it:
    paths relative to the list (-F) or to the working folder (-f), and
    '-I dir' with a space, which Verilator would take for a source file."""
    filelist = Path(filelist)
    base = relative_to or filelist.parent
    words = []
    for line in filelist.read_text().splitlines():
        line = line.split("//", 1)[0].split("#", 1)[0]
        words += line.split()
    args = []
    k = 0
    while k < len(words):
        word = words[k]
        if word in ("-F", "-f", "-I", "-y", "-v") and k + 1 < len(words):
            value = words[k + 1]
            k += 2
        else:
            value = None
            k += 1
        if word == "-F":
            args += flatten(base / value)
        elif word == "-f":
            args += flatten(ROOT / value, ROOT)
        elif word == "-I":
            args.append(f"-I{(base / value).resolve()}")
        elif word.startswith("-I"):
            args.append(f"-I{(base / word[2:]).resolve()}")
        elif word.startswith("+incdir+"):
            args += [f"-I{(base / d).resolve()}" for d in word[len("+incdir+"):].split("+") if d]
        elif word in ("-y", "-v"):
            args += [word, str((base / value).resolve())]
        elif word.startswith(("-", "+")):
            args.append(word)
        else:
            args.append(str((base / word).resolve()))
    return args


def build(toplevel, filelist, build_dir, jobs):
    from cocotb_tools import runner as runners

    # the runner compiles on at most four jobs unless told otherwise; under
    # make -jN the compile takes make's job slots instead
    runners.MAX_PARALLEL_BUILD_JOBS = jobs
    shared = "--jobserver-auth=fifo:" in os.environ.get("MAKEFLAGS", "")

    class Verilator(runners.Verilator):
        def _build_command(self):
            commands = super()._build_command()
            if shared:
                for command in commands:
                    if command[:2] == ["make", "-j"]:
                        del command[1:3]
            return commands

    runner = Verilator()
    log = build_dir.parent / f"build_{toplevel}.log"
    sources = [CONTROL_FILE, COVER_SOURCE] if COVER_SOURCE else [CONTROL_FILE]
    runner.build(hdl_toplevel=toplevel, build_dir=build_dir, sources=sources,
                 build_args=flatten(ROOT / filelist) + BUILD_ARGS, log_file=log)


def split_run(name):
    """The test module of a run and its cocotb test filter: module alone runs
    every case, module+case that case only, and module-case every other."""
    for sign in "+-":
        module, found, case = name.partition(sign)
        if found:
            return module, rf"\.{case}$" if sign == "+" else rf"^(?!.*\.{case}$)"
    return name, None


def run_one(toplevel, name, build_dir, run_dir, seed):
    """One test module, or part of one, in this process; results.xml, sim.log
    and coverage.dat land in run_dir."""
    from cocotb_tools.runner import get_runner

    module, test_filter = split_run(name)

    runner = get_runner("verilator")
    run_dir.mkdir(parents=True, exist_ok=True)
    plusargs = [
        f"+verilator+coverage+file+{run_dir / 'coverage.dat'}",
        f"+verilator+seed+{seed}",
        "+verilator+rand+reset+2",
        # an assertion error is counted and ends the run non-zero, after the remaining tests
        "+verilator+error+limit+1000",
    ]
    try:
        runner.test(test_module=module, hdl_toplevel=toplevel, hdl_toplevel_lang="verilog",
                    build_dir=build_dir, test_dir=run_dir, results_xml=str(run_dir / "results.xml"),
                    seed=seed, plusargs=plusargs, log_file=run_dir / "sim.log", test_filter=test_filter,
                    extra_env={"COCOTB_TRUST_INERTIAL_WRITES": "0"})
    except RuntimeError:
        return 1
    return 0


def spawn(module, toplevel, build_dir, run_dir, seed):
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join([str(p) for p in TEST_PATHS] + [env.get("PYTHONPATH", "")]).rstrip(os.pathsep)
    run_dir.mkdir(parents=True, exist_ok=True)
    for stale in ("results.xml", "coverage.dat", "sim.log"):
        (run_dir / stale).unlink(missing_ok=True)
    command = [sys.executable, __file__, "one", module, toplevel, str(build_dir), str(run_dir), str(seed)]
    with open(run_dir / "runner.log", "w") as out:
        return run_timed(command, MODULE_TIMEOUT_S, env=env, stdout=out, stderr=subprocess.STDOUT)


def check(module, status, run_dir):
    """dv/check_results.py on the module's results, as for the team's simulator."""
    sim_status = 1 if status else 0
    result = subprocess.run([sys.executable, str(ROOT / "dv/check_results.py"), str(run_dir / "results.xml"),
                             str(run_dir / "sim.log"), str(sim_status)], capture_output=True, text=True)
    lines = [line for line in result.stdout.splitlines() if line.strip()]
    if status == "timeout":
        lines.insert(0, f"FAIL: stopped after {MODULE_TIMEOUT_S} s")
    return result.returncode == 0 and status != "timeout", lines


def configure(options):
    global COVER_SOURCE, CONTROL_FILE, TEST_PATHS
    COVER_SOURCE = ROOT / options["cover_source"] if options["cover_source"] else None
    CONTROL_FILE = ROOT / options["control"]
    TEST_PATHS = [ROOT / path for path in options["test_paths"].split(":")]
    BUILD_ARGS.extend(options["build_arg"])


def main_all(args):
    options = {key: getattr(args, key) for key in ("cover_source", "control", "test_paths", "build_arg")}
    configure(options)
    # the build processes read the same options
    os.environ["EP_COVERAGE_OPTIONS"] = json.dumps(options)
    build_root = Path(args.build).resolve()
    build_root.mkdir(parents=True, exist_ok=True)
    modules = read_modules(args.modules)
    if args.stage != "build":
        shutil.rmtree(build_root / "run", ignore_errors=True)

    # one build per testbench top, each in a process of its own; the modules
    # of a top start as soon as its build is done, longest first from the
    # durations of the last run, or else those named first, then as listed
    durations_file = build_root / "durations.json"
    durations = json.loads(durations_file.read_text()) if durations_file.exists() else {}
    first = args.first.split()
    tops = list(dict.fromkeys((top, filelist) for _, top, filelist in modules))
    steps = {"build": f"building {', '.join(top for top, _ in tops)}",
             "run": f"running {len(modules)} test modules",
             "all": f"building {', '.join(top for top, _ in tops)}, then running {len(modules)} test modules"}
    print(f"coverage: {steps[args.stage]}", flush=True)
    broken = set()
    results = {}
    usage = {}
    lock = threading.Lock()
    pool = Pool(Slots(args.jobs))

    def run_module(module, top):
        outcome = spawn(module, top, build_root / top, build_root / "run" / module, args.seed)
        with lock:
            results[module] = outcome

    def submit_runs(top):
        for order, (module, _, _) in enumerate(m for m in modules if m[1] == top):
            hint = first.index(module) if module in first else len(first)
            pool.submit((1, -durations.get(module, 1e9), hint, order), run_module, module, top)

    # the old binary goes first, so that a failed build leaves none to run;
    # its archive goes too, because Verilator's make file has '..' on VPATH,
    # and with nothing to compile make takes the build folder for the binary
    def build_top(top, filelist):
        (build_root / top / top).unlink(missing_ok=True)
        (build_root / top / "Vtop__ALL.a").unlink(missing_ok=True)
        command = [sys.executable, __file__, "build", top, filelist, str(build_root / top), str(args.jobs)]
        with open(build_root / f"build_{top}.runner.log", "w") as out:
            status, *seconds = run_timed(command, MODULE_TIMEOUT_S, stdout=out, stderr=subprocess.STDOUT)
        with lock:
            usage[f"build {top}"] = seconds
        if status != 0 or not (build_root / top / top).exists():
            print(f"FAIL: build of {top} ({status}); see {build_root / f'build_{top}.log'}", flush=True)
            broken.add(top)
        elif args.stage == "all":
            submit_runs(top)

    for order, (top, filelist) in enumerate(tops):
        if args.stage != "run":
            pool.submit((0, order), build_top, top, filelist)
        elif (build_root / top / top).exists():
            submit_runs(top)
        else:
            print(f"FAIL: {top} is not built", flush=True)
            broken.add(top)
    pool.join()
    if args.stage == "build":
        (build_root / "usage-build.txt").write_text("".join(f"{name} {wall:.1f} {user:.1f} {system:.1f}\n"
                                                            for name, (wall, user, system) in usage.items()))
        for top, _ in tops:
            wall, user, system = usage[f"build {top}"]
            print(f"{top}: {'FAIL' if top in broken else 'built'} in {wall:.0f} s, "
                  f"{user + system:.0f} s of processor time")
        return 1 if broken else 0
    for module, (status, *seconds) in results.items():
        usage[module] = seconds
        durations[module] = round(seconds[0], 1)
    durations_file.write_text(json.dumps(durations, indent=1, sort_keys=True) + "\n")
    (build_root / "usage.txt").write_text("".join(f"{name} {wall:.1f} {user:.1f} {system:.1f}\n"
                                                  for name, (wall, user, system) in usage.items()))

    failed = [f"{m[0]} (testbench {m[1]} did not build)" for m in modules if m[1] in broken]
    for module, top, _ in modules:
        if module not in results:
            print(f"{module}: FAIL, not run because {top} did not build")
            continue
        status, seconds, user, system = results[module]
        ok, lines = check(module, status, build_root / "run" / module)
        print(f"{module}: {'pass' if ok else 'FAIL'} in {seconds:.0f} s, {user + system:.0f} s of processor time")
        for line in lines:
            if not ok or line.startswith("known failure"):
                print(f"  {line}")
        if not ok:
            failed.append(module)
    (build_root / "failed.txt").write_text("".join(f"{name}\n" for name in failed))
    return 1 if failed else 0


def main():
    if len(sys.argv) > 1 and sys.argv[1] == "one":
        module, toplevel, build_dir, run_dir, seed = sys.argv[2:7]
        return run_one(toplevel, module, Path(build_dir), Path(run_dir), int(seed))
    if len(sys.argv) > 1 and sys.argv[1] == "build":
        toplevel, filelist, build_dir, jobs = sys.argv[2:6]
        configure(json.loads(os.environ["EP_COVERAGE_OPTIONS"]))
        build(toplevel, filelist, Path(build_dir), int(jobs))
        return 0
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True)
    parser.add_argument("--modules", required=True, help="file of 'test_module toplevel filelist' lines")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cover-source", default="dv/coverage/ep_bc_cover.sv", help="empty for none")
    parser.add_argument("--control", default="dv/coverage/verilator.vlt")
    parser.add_argument("--test-paths", default="dv/tb:dv/tests:dv/unit")
    parser.add_argument("--build-arg", action="append", default=[], help="further Verilator argument")
    parser.add_argument("--first", default="", help="modules to start first, longest first")
    parser.add_argument("--stage", choices=["build", "run", "all"], default="all",
                        help="build the tops, run the modules on tops already built, or both")
    return main_all(parser.parse_args())


if __name__ == "__main__":
    sys.exit(main())
