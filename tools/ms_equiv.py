#!/usr/bin/env python3
# ============================================================================
# ms_equiv.py : eqcheck proof of one netlist against the RTL
# ============================================================================

import argparse
import shutil
import subprocess
import sys
import time
from pathlib import Path

# Findings of the reference that widen what the netlist may do
LOOSE_FINDINGS = ("x", "z", "undriven", "full_case", "parallel_case", "latch")

# Exit codes of eqcheck
VERDICTS = {
    0: "equivalent",
    1: "not equivalent",
    2: "no answer",
    3: "netlist refused",
    4: "job, library or reference refused",
    5: "checker could not run",
}


def parse_arguments():
    parser = argparse.ArgumentParser()
    parser.add_argument("--top", required=True)
    parser.add_argument("--list", required=True)
    parser.add_argument("--source", action="append", default=[])
    parser.add_argument("--define", action="append", default=[])
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--blackbox", action="append", default=[])
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--stages", required=True)
    parser.add_argument("--work", required=True)
    parser.add_argument("--clock", action="append", default=[])
    parser.add_argument("--ignore-cell", action="append", default=[])
    parser.add_argument("--budget", type=int, default=3600)
    parser.add_argument("--memory", type=int, default=0)
    parser.add_argument("--label", default="netlist")
    parser.add_argument("--synth-tool", default="gatesyn")
    parser.add_argument("--equiv-tool", default="eqcheck")
    return parser.parse_args()


def quoted(items):
    return "[" + ", ".join("'%s'" % item for item in items) + "]"


def run_logged(command, folder, log_name, limit):
    with open(folder / log_name, "w") as log:
        log.write(" ".join(str(word) for word in command) + "\n\n")
        log.flush()
        try:
            return subprocess.run(command, cwd=folder, stdout=log, stderr=subprocess.STDOUT,
                                  timeout=limit).returncode
        except subprocess.TimeoutExpired:
            return None


def main():
    args = parse_arguments()
    name = "%s %s" % (args.top, args.label)
    started = time.monotonic()
    work = Path(args.work).resolve()

    def finish(passed, reason):
        seconds = time.monotonic() - started
        verdict = "PASS" if passed else "FAIL"
        line = "%s %s, %s, %.0f s" % (verdict, name, reason, seconds)
        if work.is_dir():
            (work / "result").write_text(line + "\n")
        print("%-6s equiv %s (%s, %.0f s), see %s" % (verdict, name, reason, seconds, work))
        sys.exit(0 if passed else 1)

    # Inputs
    netlist = Path(args.netlist)
    stages = Path(args.stages)
    if not netlist.is_file():
        finish(False, "netlist %s is missing" % netlist)
    if not (stages / "hints.lec").is_file():
        finish(False, "stages folder %s has no hints.lec" % stages)
    if not args.clock:
        finish(False, "no clock given")
    for library in args.lib:
        if not Path(library).is_file():
            finish(False, "library %s is missing" % library)

    # The checker refuses inputs in its own folder and paths through links,
    # so every input is copied one folder below a resolved work folder.
    if work.exists():
        shutil.rmtree(work)
    inputs = work / "in"
    inputs.mkdir(parents=True)
    shutil.copyfile(netlist, inputs / ("%s.v" % args.top))
    shutil.copytree(stages, inputs / "stages", symlinks=False)

    # Reference
    command = [args.synth_tool, "ref", "--top", args.top]
    for define in args.define:
        command += ["-D", define]
    for parameter in args.param:
        command += ["-G", parameter]
    for library in args.lib:
        command += ["--lib", library]
    if args.blackbox:
        command += ["--boxes-by-parameters"]
    for module in args.blackbox:
        command += ["--blackbox", module]
    command += ["--findings", "in/ref.findings", "-o", "in/ref.v", "-F", Path(args.list).resolve()]
    command += [Path(source).resolve() for source in args.source]
    code = run_logged(command, work, "ref.log", 1800)
    if code != 0:
        finish(False, "reference not written (exit %s), see ref.log" % code)
    for needed in ("ref.v", "ref.v.boxes", "ref.findings"):
        if not (inputs / needed).is_file():
            finish(False, "reference file %s is missing" % needed)

    kinds = {}
    for line in (inputs / "ref.findings").read_text().splitlines():
        words = line.split()
        if words:
            kinds[words[0]] = kinds.get(words[0], 0) + 1
    if "stop" in kinds:
        finish(False, "the reference was stopped, see in/ref.findings")
    loose = ", ".join("%d %s" % (kinds[kind], kind) for kind in LOOSE_FINDINGS if kind in kinds)

    # Job
    job = [
        "input_paths:",
        "  - ['in/ref.v', 'in/ref.v.boxes']",
        "  - ['in/%s.v', 'in/ref.v.boxes']" % args.top,
        "verilog_design1_top: '%s'" % args.top,
        "verilog_design2_top: '%s'" % args.top,
        "liberty_files: %s" % quoted(Path(library).resolve() for library in args.lib),
        "mode: replace",
        "golden_x: free",
        "coarse_cells: true",
        "clock: %s" % quoted(args.clock),
        "hints: ['in/stages']",
        "budget_wall_s: %d" % args.budget,
        "report_json: report.json",
        "log_file: eqcheck.log",
    ]
    if args.memory:
        job.append("budget_rss_gb: %d" % args.memory)
    if args.ignore_cell:
        job.append("ignored_cells: %s" % quoted(args.ignore_cell))
    (work / "job.yaml").write_text("\n".join(job) + "\n")

    # Proof
    code = run_logged([args.equiv_tool, "--config", "job.yaml"], work, "eqcheck.out",
                      args.budget + 600)
    output = (work / "eqcheck.out").read_text(errors="replace")
    verdict = [line for line in output.splitlines() if "Verdict:" in line]
    if code is None:
        finish(False, "time-out after %d s" % (args.budget + 600))
    if code != 0:
        finish(False, "%s (exit %d), see eqcheck.out" % (VERDICTS.get(code, "crash"), code))
    if len(verdict) != 1 or "Verdict: EQUIVALENT (exit 0)" not in verdict[0]:
        finish(False, "exit 0 without a verdict line of equivalence, see eqcheck.out")
    reason = "equivalent"
    if loose:
        reason += ", reference findings: " + loose
    finish(True, reason)


if __name__ == "__main__":
    main()
