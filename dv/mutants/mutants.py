#!/usr/bin/env python3
# ============================================================================
# mutants.py : draw, apply and run one-line RTL mutants
# ============================================================================
import argparse
import concurrent.futures
import hashlib
import os
import re
import shutil
import signal
import subprocess
import sys
import tempfile
import time

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
TABLE = os.path.join("dv", "mutants", "mutants.tsv")
WAIVERS = os.path.join("dv", "mutants", "waivers.tsv")
EQUIVALENT = os.path.join("dv", "mutants", "equivalent.tsv")
COLUMNS = ["id", "file", "line", "old", "new", "test"]
MAX_WAIVERS = 2
TABLE_HEAD = (
    "# Deliberate test bugs planted for mutation testing. Each row is applied\n"
    "# only to a copy of the repository under build/mutants/, never to the\n"
    "# product tree, and its test must fail on that copy.\n"
)

# Evidence that a test failed on a check rather than on the build
KILL_EVIDENCE = re.compile(r"TEST FAILED|Assertion failed|%Fatal|watchdog|ERROR: ")

# ----------------------------------------------------------------------------
# Line selection
# ----------------------------------------------------------------------------
DECLARATION_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "longint", "string",
    "localparam", "parameter", "input", "output", "inout", "typedef", "struct",
    "enum", "module", "endmodule", "function", "endfunction", "task", "endtask",
    "genvar", "import", "package", "endpackage", "interface", "endinterface",
    "modport", "bind", "for", "initial", "final",
}
KEYWORDS = {
    "if", "else", "assign", "begin", "end", "case", "endcase", "default",
    "always_ff", "always_comb", "always_latch", "posedge", "negedge", "or",
    "unique", "priority", "inside",
}
SIMULATION_ONLY = re.compile(r"^`(ifdef\s+VERILATOR|ifndef\s+SYNTHESIS)\b")


def code_part(text):
    return text.split("//", 1)[0].strip()


def holds_logic(text):
    code = code_part(text)
    if not code or code.startswith(("`", ".", "*", "/*")) or "$" in code:
        return False
    first = re.match(r"[A-Za-z_]\w*", code)
    if first and first.group(0) in DECLARATION_WORDS:
        return False
    # A generate condition names only parameters, which are upper case.
    body = re.sub(r":\s*g_\w+\s*$", "", code)
    names = set(re.findall(r"(?<!['\w])[a-z_]\w*", body)) - KEYWORDS
    return bool(names)


# ----------------------------------------------------------------------------
# Elaboration-time lines
# ----------------------------------------------------------------------------
# A fault in a function that only sizes parameters or generate blocks, or in
# a generate condition, changes only the shape of a structure, so no test can
# tell it apart. A function is left out when every call of it sits in a
# parameter declaration, a generate condition or another such function. A
# package function is looked up in every RTL file, a module's own in its file.
FUNCTION_HEAD = re.compile(r"^function\b[^(;]*?(\w+)\s*[(;]")
GENERATE_CONDITION = re.compile(
    r"^((end\s+)?(else\s+)?(if|case)\b.*\bbegin\s*:\s*g_\w+$|for\s*\(\s*genvar\b)")


def rtl_files():
    found = []
    for folder, subfolders, names in os.walk(os.path.join(ROOT, "rtl")):
        subfolders.sort()
        found += [os.path.join(folder, name) for name in sorted(names)
                  if name.endswith((".sv", ".svh"))]
    return found


def read_code(path):
    with open(path) as handle:
        return [code_part(text) for text in handle]


def function_bodies(codes):
    """Name and line range (first, last, from 1) of every function."""
    bodies = []
    start = name = None
    for index, code in enumerate(codes):
        head = FUNCTION_HEAD.match(code)
        if head and start is None:
            start, name = index, head.group(1)
        elif start is not None and re.match(r"endfunction\b", code):
            bodies.append((name, start + 1, index + 1))
            start = None
    return bodies


def parameter_lines(codes):
    """Numbers of the lines of parameter and localparam declarations."""
    numbers = set()
    inside = False
    for index, code in enumerate(codes):
        if re.match(r"(localparam|parameter)\b", code):
            inside = True
        if inside:
            numbers.add(index + 1)
            if code.endswith((";", ",", ")")) or code.endswith(") ("):
                inside = False
    return numbers


def elaboration_lines(path):
    """Lines of path that are evaluated only at elaboration."""
    own = os.path.join(ROOT, path)
    codes = read_code(own)
    generate = {index + 1 for index, code in enumerate(codes) if GENERATE_CONDITION.match(code)}
    bodies = function_bodies(codes)
    if not bodies:
        return generate
    is_package = any(re.match(r"package\b", code) for code in codes)
    sources = rtl_files() if is_package else [own]

    # Every call site as (in a static line, function of this file holding it)
    calls = {name: [] for name, _, _ in bodies}
    for source in sources:
        source_codes = codes if source == own else read_code(source)
        holders = function_bodies(source_codes)
        static = parameter_lines(source_codes) | {
            index + 1 for index, code in enumerate(source_codes)
            if GENERATE_CONDITION.match(code)}
        for index, code in enumerate(source_codes):
            number = index + 1
            holder = next((item for item in holders if item[1] <= number <= item[2]), None)
            for name in calls:
                if holder and holder[0] == name and source == own:
                    continue
                if re.search(r"(?<![\w$.])%s\s*\(" % re.escape(name), code):
                    calls[name].append((number in static,
                                        holder[0] if holder and source == own else None))

    # Widen the set until no function joins it
    elaborated = set()
    changed = True
    while changed:
        changed = False
        for name in calls:
            if name in elaborated:
                continue
            if all(static or (holder in elaborated) for static, holder in calls[name]):
                elaborated.add(name)
                changed = True

    lines = set(generate)
    for name, first, last in bodies:
        if name in elaborated:
            lines.update(range(first, last + 1))
    return lines


def logic_lines(path):
    lines = []
    skip_depth = 0
    elaboration = elaboration_lines(path)
    with open(os.path.join(ROOT, path)) as handle:
        for number, text in enumerate(handle, start=1):
            stripped = text.strip()
            if number in elaboration:
                continue
            if skip_depth:
                if stripped.startswith(("`ifdef", "`ifndef")):
                    skip_depth += 1
                elif stripped.startswith(("`endif", "`else")):
                    skip_depth -= 1
                continue
            if SIMULATION_ONLY.match(stripped):
                skip_depth = 1
                continue
            if holds_logic(stripped):
                lines.append((number, stripped))
    return lines


# ----------------------------------------------------------------------------
# Fault operators, in a fixed order
# ----------------------------------------------------------------------------
def expression_start(code):
    """Index where the right-hand side or condition starts."""
    assignment = re.match(r"\s*(assign\s+)?[\w.\[\]:+\-' {},]+?\s*(<=|=)(?!=)\s*", code)
    if assignment and not code.lstrip().startswith(("if", "else")):
        return assignment.end()
    return 0


def swap_first(code, table):
    start = expression_start(code)
    pattern = "|".join(re.escape(key) for key in table)
    match = re.compile(pattern).search(code, start)
    if not match:
        return None
    return code[:match.start()] + table[match.group(0)] + code[match.end():]


def op_equality(code):
    return swap_first(code, {"==": "!=", "!=": "=="})


def op_relation(code):
    start = expression_start(code)
    match = re.compile(r"(?<![<>=!])(<=|>=|<|>)(?![<>=])").search(code, start)
    if not match or match.group(0) in ("<", ">") and code[match.start() - 1:match.start()] == "-":
        return None
    swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(0)]
    return code[:match.start()] + swapped + code[match.end():]


def op_and_or(code):
    return swap_first(code, {"&&": "||", "||": "&&", " & ": " | ", " | ": " & "})


def op_invert(code):
    match = re.match(r"((?:end\s+)?(?:else\s+)?if\s*)\((.*)\)(\s*begin.*)?$", code)
    if not match:
        return None
    return "%s(!(%s))%s" % (match.group(1), match.group(2), match.group(3) or "")


def op_plus_minus(code):
    return swap_first(code, {" + ": " - ", " - ": " + "})


def op_one_zero(code):
    start = expression_start(code)
    match = re.compile(r"1'b1|'\(1\)|(?<![\w'])'1\b").search(code, start)
    if not match:
        return None
    zero = {"1'b1": "1'b0", "'(1)": "'(0)", "'1": "'0"}[match.group(0)]
    return code[:match.start()] + zero + code[match.end():]


def op_reset_bit(code):
    match = re.match(r"(.*<=\s*)([A-Z][A-Z0-9_]*|\d+'[bdh][0-9a-fA-F_]*[1-9a-fA-F][0-9a-fA-F_]*)\s*;$",
                     code)
    if not match:
        return None
    return "%s(%s & ~1);" % (match.group(1), match.group(2))


def op_ternary(code):
    match = re.match(r"(.*\?\s*)(.+?)(\s*:\s*)(.+?)(\s*;)$", code)
    if not match or code.count("?") != 1:
        return None
    first, second = match.group(2), match.group(4)
    for part in (first, second):
        if part.count("[") != part.count("]") or part.count("(") != part.count(")"):
            return None
    return match.group(1) + second + match.group(3) + first + match.group(5)


OPERATORS = [
    op_equality, op_relation, op_and_or, op_invert, op_plus_minus, op_one_zero,
    op_reset_bit, op_ternary,
]


def mutations(text):
    code = code_part(text)
    found = []
    for operator in OPERATORS:
        changed = operator(code)
        if changed and changed != code:
            found.append(changed)
    return found


# ----------------------------------------------------------------------------
# Table
# ----------------------------------------------------------------------------
def retired_ids():
    """Numbers of rows that left the table, so that no id is used twice."""
    numbers = []
    path = os.path.join(ROOT, TABLE)
    if not os.path.exists(path):
        return numbers
    with open(path) as handle:
        for text in handle:
            if text.startswith("# retired:"):
                numbers += [int(name[1:]) for name in text.split(":", 1)[1].split()]
    return numbers


def read_table():
    rows = []
    path = os.path.join(ROOT, TABLE)
    if not os.path.exists(path):
        return rows
    with open(path) as handle:
        for text in handle:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.rstrip("\n").split("\t")
            if fields == COLUMNS:
                continue
            rows.append(dict(zip(COLUMNS, fields)))
    return rows


def read_waivers():
    waivers = {}
    path = os.path.join(ROOT, WAIVERS)
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                mutant, _, reason = text.rstrip("\n").partition("\t")
                if not reason.strip():
                    sys.exit("waiver %s has no reason" % mutant)
                waivers[mutant] = reason
    if len(waivers) > MAX_WAIVERS:
        sys.exit("%d waivers, at most %d are allowed" % (len(waivers), MAX_WAIVERS))
    return waivers


def read_equivalent():
    """Survivors to prove equivalent with eqy: id, top, file list, parameters."""
    entries = {}
    path = os.path.join(ROOT, EQUIVALENT)
    if os.path.exists(path):
        with open(path) as handle:
            for text in handle:
                if text.startswith("#") or not text.strip():
                    continue
                fields = text.rstrip("\n").split("\t")
                if len(fields) != 5 or not fields[4].strip():
                    sys.exit("equivalence entry needs id, top, file list, parameters, reason")
                entries[fields[0]] = fields[1:]
    return entries


def slang_args(folder, flist):
    """read_slang arguments for a file list, with paths inside folder."""
    args = []
    with open(os.path.join(folder, flist)) as handle:
        for text in handle:
            item = text.strip()
            if not item or item.startswith("//"):
                continue
            if item.startswith("-f "):
                args += slang_args(folder, item[3:].strip())
            elif item.startswith("+define+"):
                args += ["-D", item[len("+define+"):]]
            elif item.startswith("+incdir+"):
                args += ["-I", os.path.join(folder, item[len("+incdir+"):])]
            else:
                args.append(os.path.join(folder, item))
    return args


def prove_equivalent(build, row, entry, timeout):
    """Runs eqy between the unchanged tree and the mutant copy."""
    top, flist, params = entry[0], entry[1], entry[2].split()
    work = os.path.join(build, row["id"] + "-eqy")
    shutil.rmtree(work, ignore_errors=True)
    os.makedirs(work)
    config = os.path.join(work, "equiv.eqy")
    generics = " ".join("-G " + item for item in params)
    with open(config, "w") as handle:
        for side, folder in (("gold", ROOT),
                             ("gate", os.path.join(build, row["id"]))):
            handle.write("[%s]\n" % side)
            handle.write("read_slang %s --top %s %s\n" % (
                " ".join(slang_args(folder, flist)), top, generics))
            handle.write("prep -top %s\nmemory_map\nflatten\n\n" % top)
        handle.write("[strategy sat]\nuse sat\ndepth 5\n\n")
        handle.write("[strategy sby]\nuse sby\ndepth 10\nengine smtbmc yices\n")
    log = os.path.join(build, row["id"] + "-eqy.log")
    try:
        with open(log, "w") as handle:
            result = subprocess.run(["eqy", "-f", "-j", str(os.cpu_count() or 1), "-d",
                                     os.path.join(work, "run"), config],
                                    stdout=handle, stderr=subprocess.STDOUT, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False
    with open(log, errors="replace") as handle:
        return result.returncode == 0 and "Successfully proved" in handle.read()


def seeded_bytes(seed, size=1 << 20):
    stream = bytearray()
    counter = 0
    while len(stream) < size:
        stream += hashlib.sha256(("%s:%d" % (seed, counter)).encode()).digest()
        counter += 1
    return bytes(stream)


def draw(args):
    rows = read_table()
    taken = {(row["file"], row["line"]) for row in rows}
    targets = dict(item.split("=", 1) for item in args.units)

    candidates = []
    for path in targets:
        for number, text in logic_lines(path):
            if (path, str(number)) not in taken and mutations(text):
                candidates.append("%s:%d" % (path, number))

    with tempfile.NamedTemporaryFile() as source:
        source.write(seeded_bytes(args.seed))
        source.flush()
        order = subprocess.run(
            ["shuf", "--random-source=" + source.name],
            input="\n".join(candidates) + "\n", capture_output=True, text=True, check=True,
        ).stdout.split()

    # With --per-file the count applies to each file, taken in shuffled order
    if args.per_file:
        drawn = {}
        chosen = []
        for entry in order:
            path = entry.rsplit(":", 1)[0]
            if drawn.get(path, 0) < args.count:
                drawn[path] = drawn.get(path, 0) + 1
                chosen.append(entry)
    else:
        chosen = order[:args.count]

    next_id = 1 + max([int(row["id"][1:]) for row in rows] + retired_ids() or [0])
    added = []
    for entry in chosen:
        path, number = entry.rsplit(":", 1)
        text = logic_lines(path)
        old = dict(text)[int(number)]
        choices = mutations(old)
        new = choices[next_id % len(choices)]
        added.append(["m%03d" % next_id, path, number, code_part(old), new, targets[path]])
        next_id += 1

    path = os.path.join(ROOT, TABLE)
    fresh = not os.path.exists(path)
    with open(path, "a") as handle:
        if fresh:
            handle.write(TABLE_HEAD)
            handle.write("\t".join(COLUMNS) + "\n")
        handle.write("# draw --seed %s --count %d%s %s\n" % (
            args.seed, args.count, " --per-file" if args.per_file else "", " ".join(args.units)))
        for row in added:
            handle.write("\t".join(row) + "\n")
            print("added " + " | ".join(row))


# ----------------------------------------------------------------------------
# Run
# ----------------------------------------------------------------------------
def source_files():
    try:
        listed = subprocess.run(
            ["git", "ls-files", "--cached", "--others", "--exclude-standard"],
            cwd=ROOT, capture_output=True, text=True, check=True,
        ).stdout.split("\n")
    except (OSError, subprocess.CalledProcessError):
        listed = []
        for folder, subfolders, names in os.walk(ROOT):
            subfolders[:] = [name for name in subfolders if name not in (".git", "build")]
            listed += [os.path.relpath(os.path.join(folder, name), ROOT) for name in names]
    return [name for name in listed if name and not name.startswith("build/")
            and os.path.isfile(os.path.join(ROOT, name))]


def make_copy(folder):
    shutil.rmtree(folder, ignore_errors=True)
    for name in source_files():
        target = os.path.join(folder, name)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        shutil.copy2(os.path.join(ROOT, name), target)


def apply(folder, row, code=None):
    """Puts the new text, or the code given, in place of the old text.
    Returns the line changed, or None when the old text is gone."""
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        lines = handle.readlines()
    number = int(row["line"])
    matches = [index for index, text in enumerate(lines) if code_part(text) == row["old"]]
    if number - 1 not in matches:
        if len(matches) != 1:
            return None
        number = matches[0] + 1
    text = lines[number - 1]
    indent = text[:len(text) - len(text.lstrip())]
    comment = text.split("//", 1)[1] if "//" in text else None
    lines[number - 1] = indent + (code or row["new"]) + (" //" + comment if comment else "\n")
    with open(path, "w") as handle:
        handle.writelines(lines)
    return number


def run_test(folder, test, log, timeout, extra=()):
    # A run that times out is stopped with its whole process group, so that
    # no compiler outlives it.
    with open(log, "w") as handle:
        process = subprocess.Popen(["make", "-C", folder, "BUILD=build", "TOP_JOBS=2", test]
                                   + list(extra),
                                   stdout=handle, stderr=subprocess.STDOUT,
                                   start_new_session=True)
        try:
            returncode = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return "timeout"
    return "pass" if returncode == 0 else "fail"


def verdict(outcome, log):
    if outcome == "pass":
        return "survived"
    if outcome == "timeout":
        return "timeout"
    with open(log, errors="replace") as handle:
        return "killed" if KILL_EVIDENCE.search(handle.read()) else "no build"


def run_mutant(build, row, timeout):
    folder = os.path.join(build, row["id"])
    make_copy(folder)
    if apply(folder, row) is None:
        return "gone"
    log = os.path.join(build, row["id"] + ".log")
    return verdict(run_test(folder, row["test"], log, timeout), log)


# ----------------------------------------------------------------------------
# Top-level rows in one shared copy
# ----------------------------------------------------------------------------
# Every top-level row would otherwise rebuild the top testbench. They are
# planted together in one copy instead, each behind a comparison with a
# number given at run time (+mutant=N), so that one build serves them all.
# The copy must pass each test with no number given before it is used, and
# a row whose line cannot be rewritten that way gets a copy of its own.
SELECT_FILE = os.path.join("build", "nmt_mutant_select.sv")
SELECT_TEXT = """// nmt_mutant_select.sv : run-time choice of one planted test bug
package nmt_mutant_pkg;
  int unsigned selected = 0;
endpackage

module nmt_mutant_select;
  initial begin
    if (!$value$plusargs("mutant=%d", nmt_mutant_pkg::selected)) begin
      nmt_mutant_pkg::selected = 0;
    end
  end
endmodule

bind nmt_top_tb nmt_mutant_select u_mutant_select ();
"""
ASSIGNMENT = re.compile(r"^((?:assign\s+)?[A-Za-z_][\w.\[\]:]*\s*(?:<=|=)\s*)(.+);$")


def is_top_level(row):
    return row["test"].startswith("test-top-")


def groups(text):
    """Start and end of every parenthesized group of the text."""
    found, stack = [], []
    for index, char in enumerate(text):
        if char == "(":
            stack.append(index)
        elif char == ")" and stack:
            found.append((stack.pop(), index + 1))
    return found


def single_expression(group):
    depth = 0
    for char in group[1:-1]:
        if char in "([{":
            depth += 1
        elif char in ")]}":
            depth -= 1
        elif char in ",;" and depth == 0:
            return False
    return depth == 0


def schema_code(old, new, number):
    """The line with the old and new text chosen at run time, or None."""
    select = "(nmt_mutant_pkg::selected == %d)" % number
    old_match, new_match = ASSIGNMENT.match(old), ASSIGNMENT.match(new)
    if old_match and new_match and old_match.group(1) == new_match.group(1):
        return "%s%s ? (%s) : (%s);" % (old_match.group(1), select, new_match.group(2),
                                         old_match.group(2))
    prefix = len(os.path.commonprefix([old, new]))
    suffix = 0
    while suffix < min(len(old), len(new)) - prefix and old[-1 - suffix] == new[-1 - suffix]:
        suffix += 1
    around = [(start, end) for start, end in groups(old)
              if start <= prefix and end >= len(old) - suffix]
    if not around:
        return None
    start, end = min(around, key=lambda group: group[1] - group[0])
    old_group = old[start:end]
    new_group = new[start:len(new) - (len(old) - end)]
    if not (single_expression(old_group) and new_group.startswith("(")
            and new_group.endswith(")") and single_expression(new_group)):
        return None
    return "%s(%s ? %s : %s)%s" % (old[:start], select, new_group, old_group, old[end:])


def plant_schema(folder, rows):
    """Plants the rows that can share the copy and returns them."""
    make_copy(folder)
    planted = []
    for row in rows:
        code = schema_code(row["old"], row["new"], int(row["id"].lstrip("m")))
        if code is not None and apply(folder, row, code) is not None:
            planted.append(row)
    os.makedirs(os.path.join(folder, os.path.dirname(SELECT_FILE)), exist_ok=True)
    with open(os.path.join(folder, SELECT_FILE), "w") as handle:
        handle.write(SELECT_TEXT)
    for size in ("reduced", "full"):
        flist = os.path.join(folder, "rtl", "nmt_%s.f" % size)
        with open(flist) as handle:
            text = handle.read()
        with open(flist, "w") as handle:
            handle.write(SELECT_FILE + "\n" + text)
    return planted


def run_schema_row(folder, build, row, timeout):
    log = os.path.join(build, row["id"] + ".log")
    extra = ["TOP_PLUSARGS=+mutant=%d" % int(row["id"].lstrip("m")),
             "TOP_LOGS=build/top/logs-%s" % row["id"]]
    return verdict(run_test(folder, row["test"], log, timeout, extra), log)


def timed(function, *args):
    start = time.monotonic()
    outcome = function(*args)
    return outcome, time.monotonic() - start


def run(args):
    rows = read_table()
    waivers = read_waivers()
    if args.only:
        rows = [row for row in rows if row["id"] in args.only]
    if not rows:
        sys.exit("no mutants in %s" % TABLE)
    build = os.path.abspath(args.build)
    os.makedirs(build, exist_ok=True)

    # Each test must pass on the unchanged tree first. It runs in the tree
    # itself, so that testbenches already built by make test are reused.
    for test in sorted({row["test"] for row in rows}):
        log = os.path.join(build, "baseline-%s.log" % test)
        if run_test(ROOT, test, log, args.timeout) != "pass":
            sys.exit("baseline %s does not pass, see %s" % (test, log))

    # The top-level rows share one copy, which is built by its own baseline
    # runs beside the rows that need no top testbench. The shared rows start
    # once those runs pass.
    schema = os.path.join(build, "schema")
    shared = plant_schema(schema, [row for row in rows if is_top_level(row)])
    shared_ids = {row["id"] for row in shared}

    def schema_passes():
        for test in sorted({row["test"] for row in shared}):
            log = os.path.join(build, "schema-%s.log" % test)
            if run_test(schema, test, log, args.timeout) != "pass":
                print("shared copy fails %s with no mutant selected, so every top-level row "
                      "gets a copy of its own. The end of %s:" % (test, log))
                with open(log, errors="replace") as handle:
                    print("".join(handle.readlines()[-20:]).rstrip())
                return False
        return True

    # Rows that rebuild the top testbench start first.
    own = sorted((row for row in rows if row["id"] not in shared_ids),
                 key=lambda row: not is_top_level(row))
    outcomes = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        schema_built = pool.submit(schema_passes)
        for row in own:
            outcomes[row["id"]] = pool.submit(timed, run_mutant, build, row, args.timeout)
        use_schema = schema_built.result()
        for row in shared:
            if use_schema:
                outcomes[row["id"]] = pool.submit(timed, run_schema_row, schema, build, row,
                                                  args.timeout)
            else:
                outcomes[row["id"]] = pool.submit(timed, run_mutant, build, row, args.timeout)
        finished = [outcomes[row["id"]].result() for row in rows]
    verdicts = [verdict for verdict, _ in finished]
    seconds = [elapsed for _, elapsed in finished]

    # A survivor listed for eqy counts only when its proof succeeds.
    equivalent = read_equivalent()
    for index, row in enumerate(rows):
        if verdicts[index] == "survived" and row["id"] in equivalent:
            if prove_equivalent(build, row, equivalent[row["id"]], args.timeout):
                verdicts[index] = "equivalent"

    failures = 0
    with open(os.path.join(build, "results.tsv"), "w") as results:
        for row, verdict, elapsed in zip(rows, verdicts, seconds):
            note = ""
            if verdict in ("survived", "timeout"):
                if row["id"] in waivers:
                    note = "waived: " + waivers[row["id"]]
                else:
                    failures += 1
            elif verdict == "equivalent":
                note = "proved by eqy: " + equivalent[row["id"]][3]
            elif verdict in ("gone", "no build"):
                note = "remove this row from the table"
            line = "%-5s %-9s %5.0f s  %-12s %s:%s  %s" % (row["id"], verdict, elapsed, row["test"],
                                                           row["file"], row["line"], note)
            print(line.rstrip())
            results.write("\t".join([row["id"], verdict, "%.0f" % elapsed, note]) + "\n")

    counts = {verdict: verdicts.count(verdict) for verdict in sorted(set(verdicts))}
    print("mutants: %d, %s" % (len(rows), ", ".join("%s %d" % item for item in counts.items())))
    if failures:
        sys.exit("%d mutants not killed and not waived" % failures)


def main():
    parser = argparse.ArgumentParser(description="One-line RTL mutants")
    commands = parser.add_subparsers(dest="command", required=True)

    draw_parser = commands.add_parser("draw", help="append drawn mutants to the table")
    draw_parser.add_argument("--seed", required=True, help="seed string for shuf")
    draw_parser.add_argument("--count", type=int, required=True)
    draw_parser.add_argument("--per-file", action="store_true",
                             help="draw the count from each file rather than from all")
    draw_parser.add_argument("units", nargs="+", metavar="FILE=TEST",
                             help="unit file and the test target that must catch its mutants")
    draw_parser.set_defaults(handler=draw)

    run_parser = commands.add_parser("run", help="apply every mutant to a copy and run its test")
    run_parser.add_argument("--build", default=os.path.join("build", "mutants"))
    run_parser.add_argument("--jobs", type=int, default=os.cpu_count() or 1)
    run_parser.add_argument("--timeout", type=int, default=3600, help="seconds per test")
    run_parser.add_argument("--only", nargs="*", help="mutant ids to run")
    run_parser.set_defaults(handler=run)

    args = parser.parse_args()
    args.handler(args)


if __name__ == "__main__":
    main()
