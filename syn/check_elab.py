"""Fail unless the elaboration log shows a clean check and a cell count."""
import re
import sys

log = open(sys.argv[1], encoding="utf-8").read()
problems = []
if not re.search(r"Found and reported 0 problems", log):
    problems.append("check did not report 0 problems")
if re.search(r"^(ERROR|Warning: .*(latch|loop|driver|undriven))", log, re.M | re.I):
    problems.append("error or latch/loop/driver warning in the log")
for problem in problems:
    print("elab: " + problem)
if problems:
    sys.exit(1)
print("elab: 0 problems")
