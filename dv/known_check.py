#!/usr/bin/env python3
# ============================================================================
# known_check.py : judge a listed test by its listed reason
# ============================================================================
import re
import sys

# Lines that report a failure, the verdicts that end a run, and the stop
# after a verdict or an assertion
FAILURE = re.compile(r"ERROR|FATAL|FAIL|%Error|%Fatal|Assertion failed|"
                     r"\b[1-9][0-9]* (failures?|violations)\b")
VERDICT = re.compile(r"^TEST FAILED: .*, [0-9]+ of [0-9]+ checks failed$|"
                     r"^TEST FAILED: [0-9]+ errors$|^FAIL [0-9]+ errors$|"
                     r"%Fatal: .*: FAIL, [0-9]+ errors$|^[a-z0-9_-]+: FAIL$|"
                     r"%Fatal: \S*nmt_tb_log\.svh:[0-9]+: .*: test failed$")
STOP = re.compile(r"^%Error: \S+:[0-9]+: Verilog \$stop$")
BOUND = re.compile(r"^BOUND: checked ([0-9]+) late ([0-9]+) worst (-?[0-9]+)")
RUN_END = re.compile(r"^(PASS|FAIL): ")
LOG_NAMED = re.compile(r", log in (\S+)$")


def lines(path):
    with open(path, errors="replace") as file:
        return file.read().splitlines()


def fail(test, output, text):
    print(f"FAIL: {test}: {text}, output in {output}")
    sys.exit(1)


def main():
    test, rc, output, reason, mode = sys.argv[1:6]
    extra_logs = sys.argv[6:]
    rc = int(rc)
    out = lines(output)
    summary = ""

    # Release bound as a measurement
    if mode == "bound":
        runs = sum(1 for line in out if RUN_END.match(line))
        bounds = [BOUND.match(line) for line in out if BOUND.match(line)]
        if runs == 0 or len(bounds) != runs:
            fail(test, output, f"{len(bounds)} BOUND lines for {runs} runs")
        checked = sum(int(m.group(1)) for m in bounds)
        late = sum(int(m.group(2)) for m in bounds)
        worst = max(int(m.group(3)) for m in bounds)
        if late == 0:
            fail(test, output, f"no release-bound miss in {checked} decisions, so the listed "
                 "miss is gone")
        summary = (f"release bound missed by {late} of {checked} decisions, worst {worst} "
                   "cycles")
        if not reason:
            if rc != 0:
                fail(test, output, "fails on a check other than the release bound")
            print(f"KNOWN ISSUE: {test}: {summary}")
            return

    # Listed reason
    if not reason:
        fail(test, output, "no listed reason in the Makefile")
    if rc == 0:
        fail(test, output, "passes but is listed in KNOWN_FAIL")
    pattern = re.compile(reason)
    logs = extra_logs + [m.group(1) for m in map(LOG_NAMED.search, out) if m]
    counted = 0
    for log in logs or [output]:
        try:
            text = lines(log)
        except OSError:
            fail(test, output, f"no log {log}")
        if not any(VERDICT.search(line) or STOP.match(line) for line in text):
            fail(test, output, f"{log} ends without a verdict or a stop")
        found = [line for line in text if FAILURE.search(line) and not VERDICT.search(line)
                 and not STOP.match(line)]
        other = [line for line in found if not pattern.search(line)]
        if other:
            print("\n".join(other[:5]))
            fail(test, output, f"fails on more than its listed reason, in {log}")
        counted += len(found)
    if counted == 0:
        fail(test, output, "fails without a line of its listed reason")
    print(f"KNOWN ISSUE: {test}: {counted} failure lines, all of the listed reason" +
          (f", {summary}" if summary else ""))


if __name__ == "__main__":
    main()
