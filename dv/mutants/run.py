#!/usr/bin/env python3
import argparse
import concurrent.futures
import os
import pathlib
import shutil
import subprocess
import sys
import time

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
sys.path[:0] = [str(HERE), str(HERE.parent)]
from draw import COLUMNS, read_table  # noqa: E402
from results import collect, read_known  # noqa: E402


def copy_with_fault(row, work, filelist):
    """Copy rtl/ into the mutant folder, change its one line and write a file list for a build run there."""
    shutil.rmtree(work, ignore_errors=True)
    shutil.copytree("rtl", work / "rtl")
    path = work / row["file"]
    lines = path.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        raise ValueError(f"{row['file']}:{row['line']} no longer reads '{row['old']}'")
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    path.write_text("".join(lines))

    # The build runs in the mutant folder with the same relative source names as the main build,
    # because the generated C++ quotes them and would otherwise differ in every file
    for shared in ("dv", "syn", "Makefile"):
        (work / shared).symlink_to(ROOT / shared)
    rewritten = []
    for line in pathlib.Path(filelist).read_text().splitlines():
        words = [
            word if word.startswith(("rtl/", "-", "+")) or not (ROOT / word).exists()
            else str(ROOT / word)
            for word in line.split()
        ]
        rewritten.append(" ".join(words))
    (work / "tnb.f").write_text("\n".join(rewritten) + "\n")


# A row proved or argued equivalent names no test, only the reason, as "equivalent: ..."
WAIVER = "equivalent:"
MAX_WAIVED = 2


def simulated(detail):
    """Tell a test that failed inside the simulation from one that never ran or left no result."""
    if detail in ("not run", "time-out"):
        return False
    return not detail.startswith(
        ("no result, the simulation stopped in ", "no results file, see ", "no result recorded, see ",
         "simulator exit status ")
    )


def run_row(row, arguments):
    work = pathlib.Path(arguments.work) / row["id"]
    test = row["test"].strip()
    if test.startswith(WAIVER):
        return "waived", test[len(WAIVER):].strip()
    if not test:
        return "survived", "no test named in the table"
    module, _, testcase = test.partition(".")
    try:
        copy_with_fault(row, work, arguments.filelist)
    except (OSError, ValueError) as error:
        return "not built", str(error)

    make = [
        "make",
        "--no-print-directory",
        "-C",
        str(work),
        "BUILD=build",
        "FILELIST=tnb.f",
        f"TESTS={pathlib.Path(arguments.tests).resolve()}",
        f"KNOWN_ISSUES={pathlib.Path(arguments.known).resolve()}",
        f"MODULE={module}",
        f"TESTCASE={testcase}",
        f"TEST_TIMEOUT={arguments.timeout}",
        f"JOBS={arguments.build_jobs}",
    ]
    if arguments.opt:
        make.append(f"OPT_FAST={arguments.opt}")
    with (work / "make.log").open("w") as log:
        started = time.monotonic()
        built = subprocess.run(make + ["build"], stdout=log, stderr=subprocess.STDOUT, env=arguments.environment)
        if built.returncode != 0:
            return "not built", f"see {work / 'make.log'}"
        ran = time.monotonic()
        subprocess.run(make + ["test"], stdout=log, stderr=subprocess.STDOUT, env=arguments.environment)
        print(f"mutant {row['id']}: build {ran - started:.0f} s, run {time.monotonic() - ran:.0f} s", file=log)
    build = work / "build"
    shutil.rmtree(build / "sim", ignore_errors=True)
    shutil.rmtree(build / "sim_npt", ignore_errors=True)

    known = read_known(arguments.known)
    rows = collect(build / "results", arguments.tests, [module], [testcase] if testcase else [])
    failures = [
        (name, detail)
        for module_name, name, outcome, detail in rows
        if outcome == "failed" and f"{module_name}.{name}" not in known
    ]
    if not rows:
        return "survived", "no test ran"
    if any(detail == "time-out" for _, detail in failures):
        return "survived", "time-out"
    killing = [(name, detail) for name, detail in failures if simulated(detail)]
    if killing:
        name, detail = killing[0]
        return "killed", f"{name}: {detail}"
    if failures:
        name, detail = failures[0]
        return "not run", f"{name}: {detail}"
    return "survived", f"{len(rows)} tests passed"


def main():
    parser = argparse.ArgumentParser(description="Apply each one-line fault to a copy of rtl/ and run its test.")
    parser.add_argument("ids", nargs="*", help="rows to run, all when none are named")
    parser.add_argument("--table", default="dv/mutants/mutants.tsv")
    parser.add_argument("--filelist", default="rtl/tnb.f")
    parser.add_argument("--tests", default="dv/tests")
    parser.add_argument("--known", default="dv/known_issues.txt")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=900)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("MUTANT_JOBS", "2")))
    parser.add_argument("--build-jobs", type=int, default=2, help="compile jobs within one mutant build")
    # A model at -Og compiles in about a third of the -Os time and runs its one test about 1.5 times
    # slower, which is the shorter total for a single test
    parser.add_argument("--opt", default="-Og", help="C++ optimization of the model (--opt=-O2), empty for the default")
    parser.add_argument("--status", help="file that receives passed or failed")
    arguments = parser.parse_args()

    # Mutant builds share one compiler cache, so C++ files that a fault leaves unchanged compile once
    arguments.environment = dict(os.environ)
    if "OBJCACHE" not in arguments.environment and shutil.which("ccache"):
        arguments.environment["OBJCACHE"] = "ccache"
    arguments.environment.setdefault("CCACHE_DIR", str(pathlib.Path(arguments.work).resolve() / "ccache"))

    rows = read_table(pathlib.Path(arguments.table))
    if not rows:
        raise SystemExit(f"no rows in {arguments.table}")
    missing = set(arguments.ids) - {row["id"] for row in rows}
    if missing:
        raise SystemExit(f"no rows {' '.join(sorted(missing))} in {arguments.table}")
    selected = [row for row in rows if not arguments.ids or row["id"] in arguments.ids]

    def run_checked(row):
        if set(COLUMNS) - set(row):
            return "not built", "row has missing columns"
        return run_row(row, arguments)

    counts = {"killed": 0, "survived": 0, "not built": 0, "not run": 0, "waived": 0}
    print("\t".join(("id", "unit", "kind", "test", "result", "detail")))
    with concurrent.futures.ThreadPoolExecutor(max_workers=max(1, arguments.jobs)) as pool:
        for row, (result, detail) in zip(selected, pool.map(run_checked, selected)):
            counts[result] += 1
            print("\t".join((row["id"], row["unit"], row["kind"], row["test"] or "-", result, detail)), flush=True)

    print(f"{counts['killed']} killed, {counts['survived']} survived, {counts['not built']} not built, "
          f"{counts['not run']} not run, {counts['waived']} waived")
    waived_total = sum(1 for row in rows if row.get("test", "").strip().startswith(WAIVER))
    passed = counts["killed"] + counts["waived"] == len(selected) and waived_total <= MAX_WAIVED
    if waived_total > MAX_WAIVED:
        print(f"mutants: {waived_total} rows waived, at most {MAX_WAIVED} allowed")
    if arguments.status:
        pathlib.Path(arguments.status).parent.mkdir(parents=True, exist_ok=True)
        pathlib.Path(arguments.status).write_text("passed\n" if passed else "failed\n")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
