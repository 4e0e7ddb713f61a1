#!/usr/bin/env python3
# ============================================================================
# coverage_table.py : coverage table per RTL unit from Verilator data
# ============================================================================
import argparse
import fnmatch
import os
import re
import sys

POINT = re.compile(r"^C '(.*)' (\d+)$")
ARMS = {"if", "else", "elsif", "case"}


def fail(message):
    print(f"FAIL: coverage: {message}")
    sys.exit(1)


# ----------------------------------------------------------------------------
# Data files
# ----------------------------------------------------------------------------
def read_points(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as data:
        for number, text in enumerate(data, 1):
            text = text.rstrip("\n")
            if not text or text.startswith("#"):
                continue
            match = POINT.match(text)
            if not match:
                fail(f"{path}:{number}: unparsed line")
            fields = {}
            for item in match.group(1).split("\x01"):
                if item:
                    key, _, value = item.partition("\x02")
                    fields[key] = value
            if "f" not in fields or "l" not in fields:
                fail(f"{path}:{number}: point without file or line")
            points.append((fields, int(match.group(2))))
    return points


def rtl_path(name):
    name = name.replace("\\", "/")
    if os.path.isabs(name):
        name = os.path.relpath(name)
    return name if name.startswith("rtl/") else None


def unit_of(path):
    parts = path.split("/")
    return "/".join(parts[:2]) if len(parts) > 2 else "rtl (top files)"


def source_lines(fields):
    lines = set()
    for span in fields.get("S", fields["l"]).split(","):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


# ----------------------------------------------------------------------------
# Exclusions
# ----------------------------------------------------------------------------
def read_exclusions(path):
    rules = []
    with open(path, encoding="utf-8") as text:
        for number, line in enumerate(text, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            words = line.split()
            if len(words) < 4:
                fail(f"{path}:{number}: an exclusion needs a target, a range and a reason")
            target, span = words[0], words[1]
            if target == "cover":
                rules.append({"kind": "cover", "pattern": span, "where": number, "used": 0})
                continue
            if span == "all":
                first, last = 0, 1 << 30
            else:
                match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
                if not match:
                    fail(f"{path}:{number}: bad line range {span}")
                first = int(match.group(1))
                last = int(match.group(2) or first)
            rules.append({"kind": "code", "pattern": target, "first": first, "last": last,
                          "where": number, "used": 0})
    return rules


def excluded(rules, path, line):
    for rule in rules:
        if rule["kind"] == "code" and fnmatch.fnmatch(path, rule["pattern"]) \
                and rule["first"] <= line <= rule["last"]:
            rule["used"] += 1
            return True
    return False


def cover_excluded(rules, name):
    for rule in rules:
        if rule["kind"] == "cover" and fnmatch.fnmatch(name, rule["pattern"]):
            rule["used"] += 1
            return True
    return False


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--merged", required=True)
    parser.add_argument("--exclude", required=True)
    parser.add_argument("--points", default="")
    parser.add_argument("--limit", type=float, default=90.0)
    args = parser.parse_args()

    runs = sorted(os.listdir(args.data)) if os.path.isdir(args.data) else []
    if not runs:
        fail(f"no data files in {args.data}")
    for run in runs:
        if not read_points(os.path.join(args.data, run)):
            fail(f"data file {run} is empty, so its run wrote no coverage")
    points = read_points(args.merged)
    rules = read_exclusions(args.exclude)

    lines = {}
    arms = {}
    covers = {}
    for fields, count in points:
        kind = fields.get("t", "")
        if kind in ("user", "covergroup"):
            name = fields.get("h", fields.get("o", ""))
            if kind == "covergroup":
                key = name
            else:
                key = (fields["f"], fields["l"], fields.get("o", ""))
            entry = covers.setdefault(key, {"fields": fields, "count": 0})
            entry["count"] += count
            continue
        path = rtl_path(fields["f"])
        if path is None or kind not in ("line", "branch"):
            continue
        for line in source_lines(fields):
            lines[(path, line)] = lines.get((path, line), False) or count > 0
        if fields.get("o") in ARMS:
            key = (path, int(fields["l"]), fields.get("n", ""), fields["o"])
            arms[key] = arms.get(key, False) or count > 0

    table = {}
    for (path, line), hit in lines.items():
        row = table.setdefault(unit_of(path), [0, 0, 0, 0, 0])
        if excluded(rules, path, line):
            row[4] += 1
            continue
        row[0] += hit
        row[1] += 1
    for (path, line, _, _), hit in arms.items():
        row = table.setdefault(unit_of(path), [0, 0, 0, 0, 0])
        if excluded(rules, path, line):
            row[4] += 1
            continue
        row[2] += hit
        row[3] += 1

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    header = f"{'Unit':<18} {'Lines':>13} {'Line %':>7} {'Branches':>13} {'Branch %':>9} {'Excluded':>9}"
    print(header)
    print("-" * len(header))
    total = [0, 0, 0, 0, 0]
    for unit in sorted(table):
        row = table[unit]
        total = [a + b for a, b in zip(total, row)]
        print(f"{unit:<18} {row[0]:>6}/{row[1]:<6} {percent(row[0], row[1]):>7.1f} "
              f"{row[2]:>6}/{row[3]:<6} {percent(row[2], row[3]):>9.1f} {row[4]:>9}")
    print("-" * len(header))
    print(f"{'Total':<18} {total[0]:>6}/{total[1]:<6} {percent(total[0], total[1]):>7.1f} "
          f"{total[2]:>6}/{total[3]:<6} {percent(total[2], total[3]):>9.1f} {total[4]:>9}")
    print(f"{len(runs)} runs merged")

    # Cover points of the test plan
    errors = []
    for name in args.points.split():
        found = [(key, entry) for key, entry in covers.items()
                 if entry["fields"].get("o") == name
                 or entry["fields"].get("page") == f"v_covergroup/{name}"]
        if not found:
            errors.append(f"cover point {name} is not in the data")
            continue
        missed = []
        for key, entry in found:
            label = key if isinstance(key, str) else name
            if entry["count"] == 0 and not cover_excluded(rules, label):
                missed.append(label)
        state = "hit" if not missed else f"{len(missed)} of {len(found)} bins not hit"
        print(f"COVER {name:<28} {len(found):>4} bins  {state}")
        for label in missed:
            print(f"  not hit: {label}")
            errors.append(f"cover point {label} not hit")

    others = [entry for entry in covers.values()
              if entry["fields"].get("t") == "user" and entry["count"] == 0]
    for entry in others:
        fields = entry["fields"]
        print(f"INFO: checker cover property not hit: {fields['f']}:{fields['l']} "
              f"{fields.get('o', '')}")

    for rule in rules:
        if not rule["used"]:
            errors.append(f"exclusion on line {rule['where']} matches nothing")
    for name, hit in (("line", total[0:2]), ("branch", total[2:4])):
        if percent(*hit) < args.limit:
            errors.append(f"{name} coverage {percent(*hit):.1f}% is below {args.limit:g}%")
    for error in errors:
        print(f"ERROR: {error}")
    if errors:
        fail(f"{len(errors)} errors")
    print("COVERAGE PASSED")


if __name__ == "__main__":
    main()
