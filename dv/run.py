#!/usr/bin/env python3
"""Run cocotb benches on the project's simulator or on Verilator and check their results."""

import argparse
import concurrent.futures
import glob
import hashlib
import json
import os
import re
import shlex
import subprocess
import sys
import threading
import time
import tomllib
import xml.etree.ElementTree as ET
from pathlib import Path

from jobserver import Jobserver

ROOT = Path(__file__).resolve().parent.parent
DV = ROOT / "dv"
KNOWN_ISSUES = ROOT / "doc" / "known_issues.rst"
jobs = Jobserver()
VERILATOR_ARGS = ["--assert", "-Wno-fatal", "-Wno-lint", "-Wno-style", "--x-initial", "unique", "--x-assign", "unique",
                  "-O2"]
# Compile the model and the Verilator runtime with -O2 in place of -Os, which runs the top-level benches about a
# seventh faster for a tenth more compile time
COMPILE_ARGS = ["OPT_FAST=-O2", "OPT_GLOBAL=-O2"]


def load_benches():
    """Benches of every bench.toml. Keys above a file's first table apply to each bench of the file, and its
    sources come ahead of a bench's own."""
    benches = {}
    for path in sorted(DV.glob("*/bench.toml")):
        with path.open("rb") as handle:
            spec = tomllib.load(handle)
        shared = {key: value for key, value in spec.items() if not isinstance(value, dict)}
        for name, bench in spec.items():
            if not isinstance(bench, dict):
                continue
            for key, value in shared.items():
                if key == "sources":
                    bench["sources"] = value + bench.get("sources", [])
                else:
                    bench.setdefault(key, value)
            bench["dir"] = path.parent
            benches[name] = bench
    return benches


def known_failures():
    """Tests named in the Failing tests section of the known-issues list."""
    if not KNOWN_ISSUES.exists():
        return set()
    section = re.search(r"^Failing tests\n-+\n(.*?)(?=^\S[^\n]*\n-+\n|\Z)", KNOWN_ISSUES.read_text(),
                        re.MULTILINE | re.DOTALL)
    if section is None:
        sys.exit(f"{KNOWN_ISSUES} has no Failing tests section")
    return set(re.findall(r"``([\w.-]+::[\w.-]+)``", section.group(1)))


def listed_files(item):
    """The files of one source item: a file, a file list (.f) or a pattern, relative to the project."""
    if item.endswith(".f"):
        files = []
        for line in (ROOT / item).read_text().splitlines():
            line = line.split("//")[0].strip()
            if line and not line.startswith(("-", "+")):
                files += listed_files(line)
        return files
    if glob.has_magic(item):
        return sorted(str(Path(path).relative_to(ROOT)) for path in glob.glob(str(ROOT / item)))
    return [item]


def expand_sources(bench):
    rtl_dir = os.environ.get("SNG_RTL_DIR")
    sources = []
    for item in bench.get("sources", []):
        for source in listed_files(item):
            if rtl_dir and source.startswith("rtl/"):
                sources.append(str(Path(rtl_dir) / source[len("rtl/"):]))
            else:
                sources.append(str(ROOT / source))
    return sources


def cocotb_env(bench, build, seed):
    env = dict(os.environ)
    python_bin = subprocess.check_output(["cocotb-config", "--python-bin"], text=True).strip()
    libpython = subprocess.check_output(["cocotb-config", "--libpython"], text=True).strip()
    entry = subprocess.check_output(["cocotb-config", "--pygpi-entry-point"], text=True).strip()
    paths = [str(bench["dir"]), str(DV / "lib"), str(DV)]
    if env.get("PYTHONPATH"):
        paths.append(env["PYTHONPATH"])
    env.update(
        {
            "COCOTB_TEST_MODULES": bench["module"],
            "COCOTB_TOPLEVEL": bench["top"],
            "TOPLEVEL_LANG": "verilog",
            "PYGPI_PYTHON_BIN": python_bin,
            "GPI_USERS": f"{libpython};{entry}",
            "COCOTB_RESULTS_FILE": str(build / "results.xml"),
            "COCOTB_RANDOM_SEED": str(seed),
            "PYTHONPATH": os.pathsep.join(paths),
            "SNG_ROOT": str(ROOT),
        }
    )
    if os.environ.get("SNG_TEST_FILTER"):
        env["COCOTB_TEST_FILTER"] = rf"(^|\.){os.environ['SNG_TEST_FILTER']}$"
    return env


def run_native(name, bench, build, seed, clock):
    command = os.environ.get("SNG_SIM_RUN")
    if not command:
        raise SystemExit("SNG_SIM_RUN is not set: run the benches through make")
    args = shlex.split(command)
    args += expand_sources(bench)
    args += shlex.split(os.environ.get("SNG_SIM_TOP_OPT", "--top")) + [bench["top"]]
    for key, value in bench.get("parameters", {}).items():
        args.append(f"-G{key}={value}")
    for define in bench.get("defines", []):
        args.append(f"-D{define}")
    env = cocotb_env(bench, build, seed)
    log = build / "sim.log"
    with log.open("w") as handle, jobs.slot():
        clock["start"] = time.time()
        proc = subprocess.run(
            args, cwd=build, env=env, stdout=handle, stderr=subprocess.STDOUT,
            timeout=bench.get("timeout_s", 600),
        )
    return proc.returncode, log


models = {}
models_lock = threading.Lock()


def model_folder(bench, models_dir):
    """The folder of the Verilator model shared by every bench with the same sources, top, parameters, defines,
    coverage setting and build options."""
    key = [expand_sources(bench), bench["top"], sorted(bench.get("parameters", {}).items()),
           sorted(bench.get("defines", [])), bool(os.environ.get("SNG_COVERAGE")), VERILATOR_ARGS, COMPILE_ARGS]
    return models_dir / f"{bench['top']}_{hashlib.sha1(json.dumps(key).encode()).hexdigest()[:10]}"


def build_model(name, bench, folder):
    """Verilate and compile a model. Return its binary, or None if the build failed."""
    share, libs = (subprocess.check_output(["cocotb-config", flag], text=True).strip()
                   for flag in ("--share", "--lib-dir"))
    verilate = ["verilator", "-cc", "--exe", "-Mdir", "obj", "--top-module", bench["top"], "--vpi", "--public-flat-rw",
                "--prefix", "Vtop", "-o", bench["top"],
                "-LDFLAGS", f"-Wl,-rpath,{libs} -L{libs} -lcocotbvpi_verilator", *VERILATOR_ARGS]
    if os.environ.get("SNG_COVERAGE"):
        verilate += ["--coverage-line", "--coverage-user"]
    verilate += [f"-G{key}={value}" for key, value in bench.get("parameters", {}).items()]
    verilate += [f"-D{define}=1" for define in bench.get("defines", [])]
    verilate += [f"{share}/lib/verilator/verilator.cpp", *expand_sources(bench)]
    # Compile on the jobserver's slots under make -j, or else on four jobs
    compile_ = ["make", "-C", "obj", "-f", "Vtop.mk", *COMPILE_ARGS] + ([] if jobs.active else ["-j4"])

    folder.mkdir(parents=True, exist_ok=True)
    log = folder / "build.log"
    seconds = []
    with log.open("w") as handle:
        for command in (verilate, compile_):
            handle.write(shlex.join(command) + "\n")
            handle.flush()
            start = time.time()
            if subprocess.run(command, cwd=folder, stdout=handle, stderr=subprocess.STDOUT,
                              pass_fds=jobs.fds).returncode:
                print(f"---- model {folder.name} for {name} failed, see {os.path.relpath(log, ROOT)}", flush=True)
                return None
            seconds.append(time.time() - start)
    print(f"---- model {folder.name} for {name} built in {sum(seconds):.0f} s (verilated in {seconds[0]:.0f} s, "
          f"compiled in {seconds[1]:.0f} s)", flush=True)
    return folder / "obj" / bench["top"]


def run_verilator(name, bench, build, seed, clock):
    folder = model_folder(bench, build.parent / "models")
    with models_lock:
        first = folder not in models
        model = models.setdefault(folder, concurrent.futures.Future())

    # Wait for a model that another bench builds without holding a job slot, and run the bench that builds a model
    # on the slot of the build, so that its simulation starts without queueing again
    if not first:
        model.result()
    with jobs.slot():
        if first:
            try:
                model.set_result(build_model(name, bench, folder))
            except BaseException as error:
                model.set_exception(error)
        binary = model.result()
        if binary is None:
            return 1, folder / "build.log"
        args = [str(binary), f"+verilator+seed+{seed}", "+verilator+rand+reset+2"]
        if os.environ.get("SNG_COVERAGE"):
            args.append(f"+verilator+coverage+file+{build / 'coverage.dat'}")
        log = build / "sim.log"
        with log.open("w") as handle:
            handle.write(f"model {os.path.relpath(binary, ROOT)}\n")
            handle.flush()
            clock["start"] = time.time()
            proc = subprocess.run(args, cwd=build, env=cocotb_env(bench, build, seed), stdout=handle,
                                  stderr=subprocess.STDOUT, timeout=bench.get("timeout_s", 600))
    return proc.returncode, log


def read_results(path):
    if not path.exists():
        return None
    outcomes = []
    for case in ET.parse(path).getroot().iter("testcase"):
        failed = case.find("failure") is not None or case.find("error") is not None
        skipped = case.find("skipped") is not None
        outcomes.append((case.get("name"), "skip" if skipped else ("fail" if failed else "pass")))
    return outcomes


def run_bench(name, bench, sim, seed):
    build = Path(os.environ.get("SNG_BUILD_DIR", ROOT / "build")) / sim / name
    build.mkdir(parents=True, exist_ok=True)
    results = build / "results.xml"
    results.unlink(missing_ok=True)
    (build / "coverage.dat").unlink(missing_ok=True)
    # Time the simulation from its start, as its wall-clock limit does, and leave out the wait for a job slot
    # and a model build
    clock = {"start": time.time()}
    try:
        runner = run_native if sim == "native" else run_verilator
        code, log = runner(name, bench, build, seed, clock)
    except subprocess.TimeoutExpired:
        return name, None, f"wall-clock limit of {bench.get('timeout_s', 600)} s", time.time() - clock["start"]
    outcomes = read_results(results)
    note = "" if code == 0 else f"simulator exit {code}, see {os.path.relpath(log, ROOT)}"
    return name, outcomes, note, time.time() - clock["start"]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("benches", nargs="*")
    parser.add_argument("--sim", choices=["native", "verilator"], default="native")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--list", action="store_true")
    args = parser.parse_args()

    benches = load_benches()
    if args.list:
        print("\n".join(benches))
        return 0
    names = args.benches or [n for n, b in benches.items() if b.get("ci", True)]
    # Start the longest benches first: the largest wall-clock limit, then the top-level benches
    names = sorted(names, key=lambda n: (-benches[n].get("timeout_s", 600), benches[n]["dir"].name != "top")
                   if n in benches else (0, True))
    missing = [n for n in names if n not in benches]
    if missing:
        print(f"unknown bench: {' '.join(missing)}")
        return 2
    expected_fail = known_failures()

    passed = failed = waived = 0
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = [pool.submit(run_bench, n, benches[n], args.sim, args.seed) for n in names]
        for job in concurrent.futures.as_completed(jobs):
            name, outcomes, note, seconds = job.result()
            if outcomes is None or not outcomes:
                print(f"FAIL {name}: no results ({note or 'empty results file'})", flush=True)
                failed += 1
                continue
            bench_broken = bool(note)
            for test, outcome in outcomes:
                key = f"{name}::{test}"
                if outcome == "pass" and not bench_broken:
                    print(f"pass {key}", flush=True)
                    passed += 1
                elif key in expected_fail:
                    print(f"known {key} ({outcome})", flush=True)
                    waived += 1
                else:
                    reason = outcome if outcome != "pass" else note
                    print(f"FAIL {key}: {reason}", flush=True)
                    failed += 1
            if bench_broken:
                print(f"FAIL {name}: {note}", flush=True)
                failed += 1
            print(f"---- {name} done in {seconds:.0f} s", flush=True)
    print(f"known failures listed in the known-issues list: {waived}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
