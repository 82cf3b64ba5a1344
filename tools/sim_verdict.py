#!/usr/bin/env python3
"""Judge one run of the team's simulator from its log, for the mutant runs.

Prints one word and exits with its code:
  failed   (0) the design was read and simulated, and a check failed at a
               simulation time: an assertion, a testbench check or its cycle
               watchdog
  passed   (1) the testbench printed its pass line and nothing failed
  unknown  (2) anything else: the sources did not compile, the run stopped
               without a failure at a simulation time, or the log is missing

Only "failed" may count as a kill; the caller runs the test elsewhere otherwise.
"""
import os
import re
import sys

# A compile or elaboration message: "FILE:LINE: error: TEXT"
COMPILE_ERROR = re.compile(r"^\S+:\d+: error:", re.M)
# A failure in simulation time: "ERROR: ..." or "FATAL: ..." followed by its time line
RUN_FAILURE = re.compile(r"^(ERROR|FATAL): .*\n\s+Time: \d+\s+Scope: ", re.M)
# The testbenches' own pass line
PASS_LINE = re.compile(r"^TEST PASSED", re.M)


def verdict(log, returncode):
    if COMPILE_ERROR.search(log):
        return "unknown"
    if returncode != 0 and RUN_FAILURE.search(log):
        return "failed"
    if returncode == 0 and PASS_LINE.search(log) and not RUN_FAILURE.search(log):
        return "passed"
    return "unknown"


def main():
    if len(sys.argv) != 3:
        print("usage: sim_verdict.py LOG RETURNCODE")
        return 2
    path, returncode = sys.argv[1], int(sys.argv[2])
    log = open(path, errors="replace").read() if os.path.exists(path) else ""
    word = verdict(log, returncode)
    print(word)
    return {"failed": 0, "passed": 1}.get(word, 2)


if __name__ == "__main__":
    sys.exit(main())
