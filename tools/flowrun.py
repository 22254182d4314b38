#!/usr/bin/env python3
# =============================================================================
# flowrun.py  Runs flow tools and judges their logs
# =============================================================================

import argparse
import fcntl
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from pathlib import Path

# -----------------------------------------------------------------------------
# Log rules
# -----------------------------------------------------------------------------
# A simulator may put the time in brackets ahead of its message.
BAD_LINE = re.compile(
    r"^(?:\[[^\]]*\]\s*)?(?:FAIL|%?(?:Error|ERROR|error|Fatal|FATAL|fatal)\b)")
ELAB_FINDING = re.compile(r"^(?:ERROR|Error|Warning|WARNING|CRITICAL)\b")


def write_status(path, word, detail=""):
    Path(path).write_text(f"{word} {detail}".rstrip() + "\n")


def read_status(path):
    try:
        text = Path(path).read_text().split(None, 1)
    except OSError:
        return None, ""
    if not text:
        return None, ""
    return text[0], text[1].strip() if len(text) > 1 else ""


def missing_inputs(needs):
    return [name for name in shlex.split(needs or "") if not Path(name).is_file()]


def run_command(command, log, timeout, append=False):
    """Runs command with its output in log; returns (code, timed_out, note)."""
    mode = "a" if append else "w"
    with open(log, mode) as out:
        out.write("$ " + shlex.join(command) + "\n")
        out.flush()
        try:
            process = subprocess.Popen(
                command, stdout=out, stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL, start_new_session=True)
        except OSError as error:
            out.write(f"cannot start {command[0]}: {error.strerror}\n")
            return None, False, f"cannot start {command[0]}"
        try:
            return process.wait(timeout=timeout), False, ""
        except subprocess.TimeoutExpired:
            # Take down the whole group, because simulators fork compilers.
            for sig in (signal.SIGTERM, signal.SIGKILL):
                try:
                    os.killpg(process.pid, sig)
                except ProcessLookupError:
                    break
                try:
                    process.wait(timeout=10)
                    break
                except subprocess.TimeoutExpired:
                    continue
            out.write(f"wall-clock timeout after {timeout:g} s\n")
            return None, True, f"wall-clock timeout after {timeout:g} s"


# -----------------------------------------------------------------------------
# check-tools
# -----------------------------------------------------------------------------
def check_tools(args):
    missing = [tool for tool in args.tools if shutil.which(tool) is None]
    for tool in missing:
        print(f"error: {tool} is not on PATH; the flow needs it", file=sys.stderr)
    return 1 if missing else 0


# -----------------------------------------------------------------------------
# elab
# -----------------------------------------------------------------------------
def elab(args):
    code, timed_out, note = run_command(args.command, args.log, args.timeout)
    lines = Path(args.log).read_text(errors="replace").splitlines()
    findings = [line for line in lines if ELAB_FINDING.match(line)]
    if code == 0 and not findings:
        print(f"elab {args.name}: clean")
        return 0
    for line in findings:
        print(f"  {line}")
    reason = note or f"exit code {code}, {len(findings)} findings"
    print(f"elab {args.name}: FAILED ({reason}), see {args.log}")
    return 1


# -----------------------------------------------------------------------------
# build
# -----------------------------------------------------------------------------
# A C++ build of the top-level testbench peaks at several GB, and make -j with
# one build per core ran the compiler out of memory. Builds take one of a few
# slots, one per 6 GB of memory, and wait for a free one.
BUILD_SLOT_GB = 6


def build_slot(folder):
    try:
        with open("/proc/meminfo") as meminfo:
            total_kb = int(meminfo.readline().split()[1])
    except (OSError, ValueError, IndexError):
        total_kb = 0
    slots = max(1, total_kb // (BUILD_SLOT_GB * 1024 * 1024))
    folder.mkdir(parents=True, exist_ok=True)
    while True:
        for n in range(slots):
            handle = open(folder / f".build-slot-{n}", "w")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
                return handle
            except OSError:
                handle.close()
        time.sleep(2)


def build(args):
    folder = Path(args.dir)
    log = folder / "build.log"
    status = folder / "build.status"
    status.unlink(missing_ok=True)
    log.write_text("")

    problem = ""
    missing = missing_inputs(args.needs)
    if not args.top:
        problem = "no testbench top is registered"
    elif missing:
        problem = "missing " + " ".join(missing)
    if problem:
        with open(log, "a") as out:
            out.write(problem + "\n")

    steps = [shlex.split(step) for step in args.compile] + [args.command]
    slot = None if problem else build_slot(folder.parent)
    started = time.monotonic()
    for step in steps if not problem else []:
        remaining = max(1, args.timeout - (time.monotonic() - started))
        code, timed_out, note = run_command(step, log, remaining, append=True)
        if code != 0:
            problem = note or f"{Path(step[0]).name} exit code {code}"
            break
    if slot is not None:
        slot.close()

    if problem:
        write_status(status, "error", problem)
        print(f"{'error':<10} build {args.name}: {problem}, see {log}")
    else:
        write_status(status, "ok")
    return 0


# -----------------------------------------------------------------------------
# run
# -----------------------------------------------------------------------------
def judge_log(log, names):
    alternatives = "|".join(re.escape(name) for name in names)
    passed = re.compile(r"^PASS (?:" + alternatives + r")(\s|$)")
    seen_pass = False
    bad = ""
    for line in Path(log).read_text(errors="replace").splitlines()[1:]:
        if passed.match(line):
            seen_pass = True
        elif not bad and BAD_LINE.match(line):
            bad = line.strip()
    return seen_pass, bad


def judge_sim_state(path):
    """Reads the team simulator's status file: how the run ended."""
    try:
        words = Path(path).read_text().split()
    except OSError:
        return "the simulator wrote no status"
    if not words:
        return "the simulator wrote an empty status"
    if words[0] == "refused":
        return "the simulator refused the sources"
    if words[0] == "stopped":
        return "the simulator stopped on a fault"
    if words[0] != "ran":
        return f"unknown simulator status {words[0]}"
    return ""


def run(args):
    run_id = f"{args.name}.{args.sim}"
    log = Path(args.dir) / f"{run_id}.log"
    status = Path(args.dir) / f"{run_id}.status"
    status.unlink(missing_ok=True)
    log.unlink(missing_ok=True)
    if args.sim_state:
        Path(args.sim_state).unlink(missing_ok=True)
    started = time.monotonic()

    word, detail = "", ""
    if args.build_dir:
        build_word, build_detail = read_status(Path(args.build_dir) / "build.status")
        if build_word != "ok":
            word, detail = "error", f"build failed: {build_detail or 'no build status'}"
            build_log = Path(args.build_dir) / "build.log"
            text = build_log.read_text(errors="replace") if build_log.exists() else ""
            log.write_text(f"{detail}\n{text}")
    # Verilator draws a fresh seed for 0, so a run would not repeat.
    if not word and not (args.seed.isdigit() and int(args.seed) > 0):
        word, detail = "error", f"seed {args.seed} is not a whole number from 1"
    if not word and args.top is not None and not args.top:
        word, detail = "error", "no testbench top is registered"
    if not word:
        missing = missing_inputs(args.needs)
        if missing:
            word, detail = "error", "missing " + " ".join(missing)
    if word and not log.exists():
        log.write_text(detail + "\n")

    if not word:
        code, timed_out, note = run_command(args.command, log, args.timeout)
        if timed_out:
            word, detail = "timeout", note
        elif code is None:
            word, detail = "error", note
        elif args.sim_state and judge_sim_state(args.sim_state):
            word, detail = "error", judge_sim_state(args.sim_state)
        else:
            names = args.pass_names.split() or [args.name]
            seen_pass, bad = judge_log(log, names)
            # A signal after a checker's message is the test failing; without
            # one it is a crash of the simulator.
            if code < 0 and not bad:
                word, detail = "error", f"killed by signal {-code}"
            elif code != 0:
                word, detail = "fail", bad or f"exit code {code}"
            elif bad:
                word, detail = "fail", bad
            elif not seen_pass:
                word, detail = "fail", f"no line PASS {' or '.join(names)}"
            else:
                word = "pass"

    write_status(status, word, detail)
    seconds = time.monotonic() - started
    tail = f"  {detail}, see {log}" if word != "pass" else ""
    print(f"{word:<10} {run_id:<32} {seconds:7.1f} s{tail}")
    return 0


# -----------------------------------------------------------------------------
# summary
# -----------------------------------------------------------------------------
def summary(args):
    known = set(args.known.split())
    tests = set(args.tests.split())
    sims = args.sims.split()
    known_runs = {f"{name}.{sim}" for name in tests for sim in sims}

    passed, failed, skipped = 0, 0, 0
    lines = []
    for entry in sorted(known):
        if entry not in tests and entry not in known_runs:
            lines.append(f"error      KNOWN_FAILING names no registered test: {entry}")
            failed += 1

    for run_id in args.runs:
        name = run_id.rsplit(".", 1)[0]
        word, detail = read_status(Path(args.dir) / f"{run_id}.status")
        is_known = name in known or run_id in known
        if word == "pass":
            passed += 1
            if is_known:
                lines.append(f"unexpected-pass {run_id}")
        elif is_known:
            skipped += 1
            lines.append(f"known-fail {run_id}")
        else:
            failed += 1
            reason = detail if word else "no result"
            lines.append(f"{word or 'error':<10} {run_id}: {reason}")

    counts = f"{passed} passed, {failed} failed"
    if skipped:
        counts += f", {skipped} skipped"
    for line in lines:
        print(line)
    print(counts)
    if args.write:
        Path(args.write).parent.mkdir(parents=True, exist_ok=True)
        Path(args.write).write_text("\n".join(lines + [counts]) + "\n")
    return 1 if failed else 0


# -----------------------------------------------------------------------------
# Command line
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(prog="flowrun.py")
    commands = parser.add_subparsers(dest="step", required=True)

    step = commands.add_parser("check-tools")
    step.add_argument("tools", nargs="+")
    step.set_defaults(handler=check_tools)

    step = commands.add_parser("elab")
    step.add_argument("--name", required=True)
    step.add_argument("--log", required=True)
    step.add_argument("--timeout", type=float, default=1800)
    step.add_argument("command", nargs=argparse.REMAINDER)
    step.set_defaults(handler=elab)

    step = commands.add_parser("build")
    step.add_argument("--name", required=True)
    step.add_argument("--dir", required=True)
    step.add_argument("--timeout", type=float, required=True)
    step.add_argument("--top", default="")
    step.add_argument("--needs", default="")
    step.add_argument("--compile", action="append", default=[])
    step.add_argument("command", nargs=argparse.REMAINDER)
    step.set_defaults(handler=build)

    step = commands.add_parser("run")
    step.add_argument("--name", required=True)
    step.add_argument("--sim", required=True)
    step.add_argument("--dir", required=True)
    step.add_argument("--seed", required=True)
    step.add_argument("--pass-names", default="")
    step.add_argument("--timeout", type=float, required=True)
    step.add_argument("--top")
    step.add_argument("--needs", default="")
    step.add_argument("--build-dir")
    step.add_argument("--sim-state")
    step.add_argument("command", nargs=argparse.REMAINDER)
    step.set_defaults(handler=run)

    step = commands.add_parser("summary")
    step.add_argument("--dir", required=True)
    step.add_argument("--known", default="")
    step.add_argument("--tests", default="")
    step.add_argument("--sims", default="")
    step.add_argument("--write")
    step.add_argument("runs", nargs="*")
    step.set_defaults(handler=summary)

    args = parser.parse_args()
    if hasattr(args, "command"):
        if args.command[:1] == ["--"]:
            args.command = args.command[1:]
        if not args.command:
            parser.error("no command after --")
    return args.handler(args)


if __name__ == "__main__":
    sys.exit(main())
