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
            if not line.strip() or line.lstrip().startswith("#"):
                continue
            fields = [field.strip() for field in line.split("|")]
            if len(fields) != 3 or not all(fields) or len(fields[2].split()) < 3:
                fail(f"{path}:{number}: an exclusion needs a target, lines and a reason")
            target, span, _ = fields
            rule = {"pattern": target, "where": number, "used": 0}
            if target == "cover":
                rule.update(kind="cover", pattern=span)
            elif span == "all":
                rule.update(kind="code", lines=None)
            elif re.fullmatch(r"\d+(-\d+)?", span):
                first, _, last = span.partition("-")
                rule.update(kind="code", lines=set(range(int(first), int(last or first) + 1)))
            else:
                if not os.path.isfile(target):
                    fail(f"{path}:{number}: {target} not found")
                with open(target, encoding="utf-8") as source:
                    found = {index for index, code in enumerate(source, 1) if span in code}
                if not found:
                    fail(f"{path}:{number}: text not found in {target}: {span}")
                rule.update(kind="code", lines=found)
            rules.append(rule)
    return rules


def excluded(rules, path, line):
    for rule in rules:
        if rule["kind"] == "code" and fnmatch.fnmatch(path, rule["pattern"]) \
                and (rule["lines"] is None or line in rule["lines"]):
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
    parser.add_argument("--list", help="file for the lines and branches not hit")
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

    # Hit, total and excluded, for lines and then for branches
    table = {}
    missed = []
    for offset, items in ((0, lines), (3, arms)):
        for key, hit in items.items():
            path, line = key[0], key[1]
            row = table.setdefault(unit_of(path), [0] * 6)
            if excluded(rules, path, line):
                row[offset + 2] += 1
                continue
            row[offset] += hit
            row[offset + 1] += 1
            if not hit:
                missed.append((path, line, "line" if offset == 0 else f"branch {key[3]}"))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    def text(name, row):
        return (f"{name:<17} {row[0]:>6} {row[1]:>6} {percent(row[0], row[1]):>7.1f} "
                f"{row[3]:>6} {row[4]:>6} {percent(row[3], row[4]):>7.1f} {row[2]:>6} {row[5]:>6}")

    header = (f"{'Unit':<17} {'Lines':>6} {'of':>6} {'%':>7} {'Branch':>6} {'of':>6} {'%':>7} "
              f"{'Excl L':>6} {'Excl B':>6}")
    print(header)
    print("-" * len(header))
    total = [0] * 6
    for unit in sorted(table):
        total = [a + b for a, b in zip(total, table[unit])]
        print(text(unit, table[unit]))
    print("-" * len(header))
    print(text("Total", total))
    print(f"{len(runs)} runs merged")
    if args.list:
        with open(args.list, "w", encoding="utf-8") as listing:
            for path, line, kind in sorted(missed):
                listing.write(f"{path}:{line} {kind}\n")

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
        print(f"INFO: cover property not hit: {fields['f']}:{fields['l']} "
              f"{fields.get('o', '')}")

    for rule in rules:
        if not rule["used"]:
            errors.append(f"exclusion on line {rule['where']} matches nothing")
    for name, hit in (("line", total[0:2]), ("branch", total[3:5])):
        if percent(*hit) < args.limit:
            errors.append(f"{name} coverage {percent(*hit):.1f}% is below {args.limit:g}%")
    for error in errors:
        print(f"ERROR: {error}")
    if errors:
        fail(f"{len(errors)} errors")
    print("COVERAGE PASSED")


if __name__ == "__main__":
    main()
