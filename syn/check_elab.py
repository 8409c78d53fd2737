"""Fail unless every check pass in the elaboration log reported 0 problems."""
import re
import sys

log = open(sys.argv[1], encoding="utf-8").read()
problems = []
reported = re.findall(r"Found and reported (\d+) problems", log)
if not reported or any(count != "0" for count in reported):
    problems.append("a check pass is missing or reported problems")
if re.search(r"^(ERROR|Warning: .*(latch|loop|driver|undriven))", log, re.M | re.I):
    problems.append("error or latch/loop/driver warning in the log")
for problem in problems:
    print("elab: " + problem)
if problems:
    sys.exit(1)
print("elab: 0 problems")
