#!/usr/bin/env python3
"""Run one proof on a copy of its sources with the deliberate test bug of formal/planted.tsv.

The run passes only if the proof fails with a counterexample trace.
"""
import argparse
import glob
import os
import re
import shutil
import signal
import subprocess
import sys
import time

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
FIELDS = ["proof", "file", "line", "old", "new", "reason"]
running = []


def stop(signum, frame):
    for process in running:
        try:
            os.killpg(process.pid, signal.SIGKILL)
        except ProcessLookupError:
            pass
    sys.exit(128 + signum)


def read_rows(path):
    rows = []
    with open(path) as table:
        for number, text in enumerate(table, 1):
            text = text.rstrip("\n")
            if not text.strip() or text.startswith("#"):
                continue
            fields = text.split("\t")
            if len(fields) != len(FIELDS):
                raise SystemExit(f"{path}:{number}: {len(fields)} fields, {len(FIELDS)} expected")
            rows.append(dict(zip(FIELDS, fields)))
    return rows


def sby_sections(path):
    sections = {}
    name = None
    with open(path) as sby:
        for text in sby:
            text = text.rstrip("\n")
            match = re.match(r"^\[(\w+)\]", text)
            if match:
                name = match.group(1)
                sections.setdefault(name, [])
            elif name and text.strip() and not text.lstrip().startswith("#"):
                sections[name].append(text)
    return sections


def sby_tasks(path):
    """Task names of a .sby file, each with whether it is a cover task."""
    tasks = []
    for text in sby_sections(path).get("tasks", []):
        words = text.replace(":", " ").split()
        tasks.append((words[0], "cover" in words))
    return tasks


def copy_sources(sby_path, scratch):
    for text in sby_sections(sby_path).get("files", []):
        source = text.split()[-1]
        target = os.path.join(scratch, source)
        os.makedirs(os.path.dirname(target) or scratch, exist_ok=True)
        if os.path.isdir(os.path.join(ROOT, source)):
            shutil.copytree(os.path.join(ROOT, source), target, dirs_exist_ok=True)
        else:
            shutil.copy(os.path.join(ROOT, source), target)


def plant(row, scratch):
    path = os.path.join(scratch, row["file"])
    if not os.path.isfile(path):
        return f"{row['file']} is not among the sources of the proof"
    with open(path) as source:
        lines = source.readlines()
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"].strip():
        return f"{row['file']}:{row['line']} does not hold the old text"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"].strip() + "\n"
    with open(path, "w") as source:
        source.writelines(lines)
    return None


def run_task(sby_file, task, scratch, limit, jobs):
    """Run one check task. Returns (failed with a trace, note)."""
    prefix = os.path.join(scratch, "run")
    log = os.path.join(scratch, f"{task}.log")
    # sby runs in a session of its own, so that a time-out also ends its solvers
    with open(log, "w") as out:
        process = subprocess.Popen(
            ["sby", "-f", "-j", str(jobs), "--prefix", prefix, sby_file, task], cwd=scratch,
            stdout=out, stderr=subprocess.STDOUT, start_new_session=True,
            env=dict(os.environ, TMPDIR="/tmp"))
        running[:] = [process]
        try:
            status = process.wait(timeout=limit)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGINT)
            try:
                process.wait(timeout=30)
            except subprocess.TimeoutExpired:
                os.killpg(process.pid, signal.SIGKILL)
                process.wait()
            return False, f"{task} undecided after {limit} s"
    with open(log) as out:
        text = out.read()
    verdict = re.findall(r"\] DONE \((\w+)", text)
    traces = [trace for trace in glob.glob(os.path.join(f"{prefix}_{task}", "engine_*", "*.vcd"))
              if "induct" not in os.path.basename(trace)]
    if verdict == ["FAIL"] and traces:
        failed = []
        base = False
        for line in text.splitlines():
            if "counterexample trace" in line:
                base = "[induction]" not in line
            match = re.search(r"failed assertion (\S+) at \S+(?: step (\d+))?", line)
            if base and match:
                failed.append(match.groups())
        if failed:
            name, step = failed[0][0].split(".")[-1], failed[0][1]
            return True, f"{task} fails, {name}" + (f" at step {step}" if step else "")
        return True, f"{task} fails"
    if verdict == ["PASS"] and status == 0:
        return False, f"{task} passes"
    if verdict == ["UNKNOWN"]:
        return False, f"{task} UNKNOWN, no counterexample"
    return False, f"{task} {'/'.join(verdict) or 'no verdict'}, exit status {status}"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("proof")
    parser.add_argument("--table", default=os.path.join(ROOT, "formal", "planted.tsv"))
    parser.add_argument("--sby", help="the proof's .sby file, formal/<proof>.sby by default")
    parser.add_argument("--build", default=os.path.join(ROOT, "build", "formal"))
    parser.add_argument("--limit", type=int, default=600, help="seconds for the whole run")
    parser.add_argument("--jobs", type=int, default=2, help="processes of one sby run")
    args = parser.parse_args()
    signal.signal(signal.SIGTERM, stop)
    signal.signal(signal.SIGINT, stop)

    start = time.time()
    rows = [row for row in read_rows(args.table) if row["proof"] == args.proof]
    sby_path = os.path.abspath(args.sby or os.path.join(ROOT, "formal", f"{args.proof}.sby"))
    if len(rows) != 1:
        note = f"{len(rows)} rows in {os.path.relpath(args.table, ROOT)}"
        passed = False
    elif not os.path.isfile(sby_path):
        note = f"missing file {os.path.relpath(sby_path, ROOT)}"
        passed = False
    else:
        row = rows[0]
        scratch = os.path.abspath(os.path.join(args.build, args.proof, "planted"))
        shutil.rmtree(scratch, ignore_errors=True)
        os.makedirs(scratch)
        copy_sources(sby_path, scratch)
        sby_copy = os.path.join(scratch, os.path.relpath(sby_path, ROOT))
        os.makedirs(os.path.dirname(sby_copy), exist_ok=True)
        shutil.copy(sby_path, sby_copy)
        note = plant(row, scratch)
        passed = False
        if note is None:
            tasks = [name for name, cover in sby_tasks(sby_path) if not cover]
            notes = [] if tasks else ["no check task"]
            for task in tasks:
                left = int(args.limit - (time.time() - start))
                if left <= 0:
                    notes.append("no time left")
                    break
                passed, task_note = run_task(os.path.relpath(sby_copy, scratch), task, scratch, left, args.jobs)
                notes.append(task_note)
                if passed or not re.search(r" (passes|UNKNOWN)", task_note):
                    break
            note = f"{row['file']}:{row['line']}, " + ", ".join(notes)
    seconds = int(time.time() - start)
    print(f"{'PASS' if passed else 'FAIL'} {args.proof} planted ({note}) [{seconds} s]")
    sys.exit(0 if passed else 1)


if __name__ == "__main__":
    main()
