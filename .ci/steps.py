#!/usr/bin/env python3
# ============================================================================
# steps.py : runs the CI steps side by side on a core budget
# ============================================================================
"""Each step is a make target of the top Makefile, ci-step-NAME, called with
CI_STEP_JOBS set to the step's own job count. A step is written
NAME:SHARE[:AFTER+AFTER], and starts once the steps it comes after have
ended and its jobs fit in the budget, in the order given: a ready step that
does not fit holds back the steps after it. Every step runs
whatever the others give. A step's output is kept in LOG_DIR/NAME.log and
shown whole when it ends."""

import argparse
import os
import subprocess
import sys
import time

# Flags of the calling make that must not reach the steps, because each step
# sets its own parallel jobs
DROPPED_FLAGS = ("-j", "--jobs", "--jobserver-auth", "--jobserver-fds", "--jobserver-style")


def step_environment():
    environment = dict(os.environ)
    for name in ("MAKEFLAGS", "MFLAGS"):
        words = environment.get(name, "").split()
        kept = [word for word in words if not word.startswith(DROPPED_FLAGS)]
        environment[name] = " ".join(kept)
    environment.pop("MAKELEVEL", None)
    return environment


def parse_step(text, cores, scale):
    name, _, rest = text.partition(":")
    share, _, after = rest.partition(":")
    try:
        share = float(share) if share else 1.0
    except ValueError:
        raise SystemExit("error: step %s: share %r is not a number" % (name, share))
    jobs = max(1, min(cores, int(round(share * cores / scale))))
    return {"name": name, "jobs": jobs, "after": [word for word in after.split("+") if word]}


def minutes(seconds):
    return "%d:%02d" % (seconds // 60, seconds % 60)


def main():
    parser = argparse.ArgumentParser(description="Run the CI steps side by side.")
    parser.add_argument("--make", default="make")
    parser.add_argument("--cores", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--load", type=float, default=1.5, help="jobs in flight per core")
    parser.add_argument("--scale", type=float, default=8.0, help="core count that the shares are written for")
    parser.add_argument("--log-dir", required=True)
    parser.add_argument("--total", default="", help="make target that prints the closing test line")
    parser.add_argument("steps", nargs="+", help="NAME:SHARE, most urgent first")
    args = parser.parse_args()

    cores = max(1, args.cores)
    budget = max(1, int(cores * args.load))
    pending = [parse_step(text, cores, args.scale) for text in args.steps]
    names = {step["name"] for step in pending}
    for step in pending:
        unknown = [name for name in step["after"] if name not in names]
        if unknown:
            raise SystemExit("error: step %s comes after %s, which is not a step" % (step["name"], " ".join(unknown)))
    os.makedirs(args.log_dir, exist_ok=True)
    environment = step_environment()
    begin = time.time()
    running = []
    finished = []
    print("ci: %d steps on %d cores, at most %d jobs at once" % (len(pending), cores, budget), flush=True)

    # Schedule
    while pending or running:
        used = sum(step["jobs"] for step in running)
        ended = {step["name"] for step in finished}
        for step in list(pending):
            if any(name not in ended for name in step["after"]):
                continue
            # A ready step that does not fit holds back the steps listed
            # after it, so that a long step is not starved by short ones.
            if used + step["jobs"] > budget and running:
                break
            log_path = os.path.join(args.log_dir, step["name"] + ".log")
            step["log"] = open(log_path, "w")
            step["start"] = time.time()
            step["process"] = subprocess.Popen(
                [args.make, "--no-print-directory", "ci-step-" + step["name"], "CI_STEP_JOBS=%d" % step["jobs"]],
                stdout=step["log"],
                stderr=subprocess.STDOUT,
                stdin=subprocess.DEVNULL,
                env=environment,
            )
            print("ci: %s started with %d jobs at %s" % (step["name"], step["jobs"], minutes(step["start"] - begin)),
                  flush=True)
            pending.remove(step)
            running.append(step)
            used += step["jobs"]

        time.sleep(2)
        for step in list(running):
            # wait4 gives the step's own CPU time, with every process below it
            pid, status, usage = os.wait4(step["process"].pid, os.WNOHANG)
            if pid == 0:
                continue
            code = os.waitstatus_to_exitcode(status)
            step["process"].returncode = code
            step["cpu"] = usage.ru_utime + usage.ru_stime
            step["log"].close()
            step["code"] = code
            step["seconds"] = time.time() - step["start"]
            running.remove(step)
            finished.append(step)
            print("", flush=True)
            print("=" * 78)
            print("ci: %s %s after %s" % (step["name"], "passed" if code == 0 else "FAILED, exit %d" % code,
                                          minutes(step["seconds"])))
            print("=" * 78, flush=True)
            with open(os.path.join(args.log_dir, step["name"] + ".log"), errors="replace") as handle:
                sys.stdout.write(handle.read())
            sys.stdout.flush()

    # Step table
    order = {text.partition(":")[0]: n for n, text in enumerate(args.steps)}
    finished.sort(key=lambda step: order[step["name"]])
    width = max(len(step["name"]) for step in finished)
    print("")
    print("ci: steps in %s on %d cores, %s of CPU time" % (minutes(time.time() - begin), cores,
                                                            minutes(sum(step["cpu"] for step in finished))))
    for step in finished:
        status = "pass" if step["code"] == 0 else "FAIL"
        print("ci step %-*s %s %7s  start %7s  jobs %d  cpu %7s" % (width, step["name"], status, minutes(step["seconds"]),
                                                                    minutes(step["start"] - begin), step["jobs"],
                                                                    minutes(step["cpu"])))
    sys.stdout.flush()
    failed = [step["name"] for step in finished if step["code"] != 0]

    # The closing test line comes last
    # make's own error line would follow the total, so it is left out.
    if args.total:
        result = subprocess.run([args.make, "--no-print-directory", args.total], env=environment,
                                stdin=subprocess.DEVNULL, stdout=subprocess.PIPE, stderr=subprocess.STDOUT,
                                text=True, errors="replace")
        lines = [line for line in result.stdout.splitlines() if not (line.startswith("make") and "***" in line)]
        print("\n".join(lines), flush=True)
        if result.returncode != 0:
            failed.append(args.total)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
