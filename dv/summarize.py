#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

TEST_LINE = re.compile(r"^\s*TEST\s+(\S+)\s+(PASS|FAIL)\b")
EXIT_LINE = re.compile(r"^EXIT\s+(\d+)\s*$")
FIGURE_LINE = re.compile(r"^(latency min|throughput|offered)\b")


def read_known(path):
    known = {}
    if not path.exists():
        return known, []
    errors = []
    for number, line in enumerate(path.read_text().splitlines(), 1):
        line = line.split("#", 1)[0].strip()
        if not line:
            continue
        fields = line.split(None, 1)
        if len(fields) < 2:
            errors.append(f"{path}:{number}: {fields[0]} has no reason")
            continue
        known[fields[0]] = fields[1]
    return known, errors


# a regress run (seed_<n>/<test>) is listed by that name, or by its test for every seed
def known_reason(known, test):
    for name in (test, test.rsplit("/", 1)[-1]):
        if name in known:
            return known[name]
    return None


def judge(log):
    if not log.exists():
        return False, "no log"
    lines = log.read_text(errors="replace").splitlines()
    results = [m.group(2) for m in map(TEST_LINE.match, lines) if m]
    exits = [int(m.group(1)) for m in map(EXIT_LINE.match, lines) if m]
    if not exits:
        return False, "no exit status"
    if exits[-1] == 124:
        return False, "wall-clock time-out"
    if not results:
        return False, f"no TEST line, exit {exits[-1]}"
    if "FAIL" in results:
        return False, "TEST FAIL"
    if exits[-1] != 0:
        return False, f"exit {exits[-1]}"
    return True, ""


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--results", type=pathlib.Path, required=True)
    parser.add_argument("--known", type=pathlib.Path, required=True)
    parser.add_argument("--tail", type=int, default=15)
    parser.add_argument("--figures", type=pathlib.Path, action="append", default=[])
    parser.add_argument("tests", nargs="+")
    args = parser.parse_args()

    known, errors = read_known(args.known)
    passed = failed = known_failed = 0
    report = []
    for test in args.tests:
        log = args.results / f"{test}.log"
        ok, why = judge(log)
        reason = known_reason(known, test)
        if reason is not None:
            if ok:
                report.append(f"FIXED {test} (listed in {args.known})")
                passed += 1
            else:
                report.append(f"KNOWN-FAIL {test}: {reason}")
                known_failed += 1
        elif ok:
            report.append(f"PASS {test}")
            passed += 1
        else:
            report.append(f"FAIL {test}: {why}")
            failed += 1
            if log.exists():
                tail = log.read_text(errors="replace").splitlines()[-args.tail:]
                print(f"--- {log} (last {len(tail)} lines)")
                print("\n".join(tail))

    run = set(args.tests) | {test.rsplit("/", 1)[-1] for test in args.tests}
    for test in sorted(known):
        if test not in run and test.rsplit("/", 1)[-1] not in run:
            report.append(f"note: {test} in {args.known} was not run")
    for error in errors:
        report.append(f"FAIL {error}")
        failed += 1

    print("\n".join(report))

    # measured figures of the top-level tests
    for folder in args.figures:
        for test in args.tests:
            log = folder / f"{test}.log"
            if log.exists():
                for line in log.read_text(errors="replace").splitlines():
                    if FIGURE_LINE.match(line):
                        print(f"figure {test}: {line}")

    print(f"known failures: {known_failed}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
