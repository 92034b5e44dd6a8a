#!/usr/bin/env python3
import hashlib
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
FILE_LIST = os.path.join(ROOT, "rtl", "ajg.f")
TABLE = os.path.join(ROOT, "dv", "mutants", "mutants.tsv")
RANDOM_SOURCE = os.path.join(ROOT, "build", "mutants", "random_source.bin")

SEED = b"ajuga-dpu mutants draw 1"
ADD_SEED = b"ajuga-dpu mutants add "  # followed by the first new id
SOURCE_COMMIT = ""
UNITS = ["cfg", "tgen", "walk", "axr", "tbw", "tbuf", "trd", "cvt", "out", "mon"]
PER_CLASS = 15
PER_UNIT_MAX = 5
COLUMNS = ["id", "unit", "file", "line", "class", "old", "new", "test", "result"]

HEADER = """\
# Deliberate test bugs: each row is one fault applied to a copy of the RTL in
# build/mutants/<id>/ by dv/mutants/run.sh, never to rtl/ itself. A row is
# killed when its test fails on the copy. Rows are only added by later draws,
# and a row leaves the table only when it no longer builds or its line is gone.
# A survivor is marked "equivalent: reason" or "waived: reason" in the result
# column (two waivers at most). An equivalence is proved by equiv/<id>.eqy.
"""

# OPERATORS, IN THE ORDER THEY ARE TRIED
# Each entry is (name, pattern, replacement). The first operator found on a
# line decides the fault, at its leftmost eligible place.
OPERATORS = [
    ("eq", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("ne", re.compile(r"!=(?!=)"), "=="),
    ("lt", re.compile(r"(?<![<])<(?![<=])"), "<="),
    ("le", re.compile(r"(?<![<>=!])<=(?!=)"), "<"),
    ("gt", re.compile(r"(?<![>=\-])>(?![>=])"), ">="),
    ("ge", re.compile(r"(?<![>=<!])>=(?!=)"), ">"),
    ("and", re.compile(r"&&"), "||"),
    ("or", re.compile(r"\|\|"), "&&"),
    ("inc", re.compile(r"\+\s*1'b1|\+\s*1(?![\d'_.])"), None),
    ("sub", re.compile(r"(?<![\-\[])-(?![\-:>=])"), "+"),
    ("not_if", None, None),
    ("bit", re.compile(r"1'b[01]"), None),
    ("inv", re.compile(r"~"), ""),
    ("shl", re.compile(r"(?<!<)<<(?![<=])"), ">>"),
]

DECL = re.compile(
    r"^\s*(input|output|inout|wire|reg|integer|genvar|localparam|parameter|real|time)\b"
)
NET_ASSIGN = re.compile(r"^\s*(wire|reg)\b[^=;]*?\b([A-Za-z_]\w*)\s*=(?!=)")
LVALUE = re.compile(
    r"^\s*(?:assign\s+)?(\{[^}]*\}|[A-Za-z_][\w.]*(?:\s*\[[^\]]*\])*)\s*(<=|=)(?!=)"
)
CASE_LABEL = re.compile(r"^\s*([\w'.,\s]+|\{[^}]*\})\s*:(?!:)")
RESET_IF = re.compile(r"^\s*if\s*\(\s*!rst_n\s*\)")
IF_HEAD = re.compile(r"^\s*(?:end\s+)?(?:else\s+)?if\s*\(")
CONSTANT = re.compile(r"^[A-Z0-9_\s()+\-*]*$")
CONSTANT_TOKEN = re.compile(r"^([A-Z_][A-Z0-9_]*|\d*'?[bdhoBDHO]?[0-9a-fA-F_]+)$")
ARITHMETIC_OPS = {"inc", "sub", "shl"}
GENERATE_IF = re.compile(r"\bbegin\s*:\s*g_")

# CLASS RULES
# Conditions are control. Otherwise the name of the target decides, in the
# order handshake, datapath, control, and a name that matches none takes the
# usual class of its unit.
CONDITION_OPS = {"eq", "ne", "lt", "le", "gt", "ge", "and", "or", "not_if"}
HANDSHAKE_NAMES = re.compile(
    r"valid|ready|empty|full|_en\b|_en_|enable|first|last|start|done|stop|take|"
    r"release|grant|ack|irq|abort|drain|fail|underflow|lock|hit|owned|issued|"
    r"pend|busy|flag|yuv|write|push|pop|_req\b|_req_"
)
DATA_NAMES = re.compile(
    r"data|pix|pair|color|crc|term|coef|csc|addr|base|pitch|offset|rgb|luma|"
    r"chroma|word|sum|prod|clip|slack|bytes|step|part|wide|cvt_"
)
CONTROL_NAMES = re.compile(
    r"state|_st\b|cnt|count|ptr|credit|level|phase|acc|timer|tag|idx|sel|mode|"
    r"fmt|rot|mirror|layout|lines|band|strip|latch|commit|run|cyc|gap|"
    r"hold|seen|wait|due|_de\b|_de_|win|active|left|mask|skip|int_|err|"
    r"head|tail|index|older|pick|beats|_id\b|arid|room|settle|group|descend|"
    r"decide|ahead|slot|prefetch|act|final|vpos|end|fin|zero|_m1|_m2|bank|"
    r"_cfg_|_u_|_v_|_u\b|_v\b"
)
CONTROL_UNITS = {"cfg", "tgen", "axr", "tbuf", "mon"}


def classify(unit, name, target, code):
    """Control for conditions, state, counters, handshakes and enables."""
    target = target.lower()
    if IF_HEAD.match(code) or name in CONDITION_OPS:
        return "control"
    if HANDSHAKE_NAMES.search(target):
        return "control"
    if DATA_NAMES.search(target):
        return "data"
    if CONTROL_NAMES.search(target):
        return "control"
    return "control" if unit in CONTROL_UNITS else "data"


def source_lines(path):
    """Lines of a source file, as committed in SOURCE_COMMIT when that is set."""
    if SOURCE_COMMIT:
        text = subprocess.run(["git", "-C", ROOT, "show", "%s:%s" % (SOURCE_COMMIT, path)],
                              capture_output=True, text=True, check=True).stdout
        return text.splitlines(True)
    with open(os.path.join(ROOT, path)) as handle:
        return handle.readlines()


def table_commit():
    """The commit that added the table, whose RTL the draw was made from."""
    result = subprocess.run(["git", "-C", ROOT, "log", "--diff-filter=A", "--format=%H", "--",
                             os.path.relpath(TABLE, ROOT)], capture_output=True, text=True)
    commits = result.stdout.split()
    return commits[-1] if commits else ""


def read_units():
    """Unit RTL files of rtl/ajg.f, in list order, with their unit names."""
    files = []
    for entry in source_lines(os.path.relpath(FILE_LIST, ROOT)):
        entry = entry.strip()
        if not entry or entry.startswith(("+", "-", "//")):
            continue
        name = os.path.basename(entry)
        for unit in UNITS:
            if re.match(r"ajg_%s(_\w+)?\.v$" % unit, name):
                files.append((unit, os.path.join("rtl", entry)))
    return files


def strip_comments(lines):
    """Code text of each line, with // and /* */ comments blanked out."""
    code = []
    in_block = False
    for text in lines:
        out = ""
        i = 0
        while i < len(text):
            if in_block:
                end = text.find("*/", i)
                if end < 0:
                    i = len(text)
                else:
                    in_block = False
                    i = end + 2
            elif text.startswith("/*", i):
                in_block = True
                i += 2
            elif text.startswith("//", i):
                break
            else:
                out += text[i]
                i += 1
        code.append(out.rstrip("\n"))
    return code


def range_spans(code):
    """Spans of [...] groups that are ranges or constant indices."""
    spans = []
    stack = []
    for i, ch in enumerate(code):
        if ch == "[":
            stack.append(i)
        elif ch == "]" and stack:
            start = stack.pop()
            inner = code[start + 1:i]
            if stack:
                continue
            if ":" in inner or CONSTANT.match(inner):
                spans.append((start, i + 1))
    return spans


def constant_operands(code, match):
    """True when both operands next to the operator are constants."""
    left = re.search(r"([\w']+)\s*\(*\s*$", code[:match.start()])
    right = re.match(r"\s*\(*\s*([\w']+)", code[match.start() + 1:])
    if match.group(0).startswith("+"):
        right = re.match(r"\s*([\w']+)", match.group(0)[1:])
    if not left or not right:
        return False
    return all(CONSTANT_TOKEN.match(token.group(1)) for token in (left, right))


def closing_paren(code, start):
    """Index of the parenthesis that closes the one at start."""
    depth = 0
    for i in range(start, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return None


def assignment_span(code):
    """(start, end, target) of 'target <=' after any else, if or case label."""
    i = 0
    while True:
        rest = code[i:]
        match = re.match(r"\s*(end|else|begin)\b", rest)
        if match:
            i += match.end()
            continue
        match = re.match(r"\s*if\s*\(", rest)
        if match:
            close = closing_paren(code, i + match.end() - 1)
            if close is None:
                return None
            i = close + 1
            continue
        match = CASE_LABEL.match(rest)
        if match:
            i += match.end()
            continue
        break
    match = LVALUE.match(code[i:])
    if not match:
        return None
    return (i, i + match.end(), re.sub(r"\s*\[.*", "", match.group(1)))


def if_condition(code):
    """Span of 'if (cond)' when the whole condition is on the line."""
    match = IF_HEAD.match(code)
    if not match:
        return None
    start = code.index("if", match.start())
    depth = 0
    for i in range(match.end() - 1, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                return (start, i + 1)
    return None


def unique_text(line, start, end):
    """Widen [start, end) to the next word on each side, then until it is unique."""
    while start > 0 and line[start - 1] == " ":
        start -= 1
    while start > 0 and not line[start - 1].isspace():
        start -= 1
    while end < len(line) and line[end] == " ":
        end += 1
    while end < len(line) and not line[end].isspace():
        end += 1
    while line.count(line[start:end]) > 1:
        if start > 0:
            start -= 1
            while start > 0 and not line[start - 1].isspace():
                start -= 1
        if end < len(line):
            end += 1
            while end < len(line) and not line[end].isspace():
                end += 1
        if start == 0 and end == len(line):
            break
    return start, end


def pick_fault(line, code, excluded):
    """First operator of the list on the code part of the line, as (old, new)."""
    spans = range_spans(code) + excluded
    for name, pattern, replacement in OPERATORS:
        if name == "not_if":
            span = if_condition(code)
            if span is None:
                continue
            cond = code[span[0]:span[1]]
            inner = cond[cond.index("(") + 1:-1]
            old = cond
            new = "if (!(%s))" % inner
            if line.count(old) != 1:
                continue
            return name, old, new
        for match in pattern.finditer(code):
            if any(s <= match.start() < e for s, e in spans):
                continue
            if name in ARITHMETIC_OPS and constant_operands(code, match):
                continue
            token = match.group(0)
            if name == "inc":
                mutated = "-" + token[1:]
            elif name == "bit":
                mutated = "1'b0" if token == "1'b1" else "1'b1"
            else:
                mutated = replacement
            start, end = unique_text(line, match.start(), match.end())
            old = line[start:end]
            if line.count(old) != 1:
                continue
            new = line[start:match.start()] + mutated + line[match.end():end]
            return name, old.strip(), new.strip()
    return None


def candidates():
    """Every candidate line as a dict, in file order."""
    found = []
    for unit, path in read_units():
        lines = [text.rstrip("\n") for text in source_lines(path)]
        code = strip_comments(lines)
        in_header = False
        skip_statement = False
        target = ""
        reset_depth = 0
        for number, (line, text) in enumerate(zip(lines, code), start=1):
            stripped = text.strip()
            if not stripped:
                continue

            # Reset branches
            in_reset = reset_depth > 0
            if reset_depth:
                reset_depth += len(re.findall(r"\bbegin\b", text))
                reset_depth -= len(re.findall(r"\bend\b", text))
                reset_depth = max(reset_depth, 0)
            elif RESET_IF.match(text):
                if stripped.endswith("begin"):
                    reset_depth = 1
                else:
                    in_reset = True

            # Module port list and plain declarations
            if re.match(r"^\s*module\b", text):
                in_header = True
            if in_header:
                if ");" in text:
                    in_header = False
                continue
            statement_start = not skip_statement and not target
            if statement_start and DECL.match(text) and not NET_ASSIGN.match(text):
                skip_statement = not stripped.endswith(";")
                continue
            if skip_statement:
                skip_statement = not stripped.endswith(";")
                continue

            # Instance connections and elaboration-time constructs
            if GENERATE_IF.search(text):
                continue
            if stripped.startswith((".", "for ", "for(", "`", "case", "endcase")):
                continue
            if re.match(r"^\s*(function|task|endfunction|endtask|always|initial|generate)\b", text):
                continue

            # The target and its assignment operator are never mutated
            excluded = []
            net = NET_ASSIGN.match(text)
            assignment = assignment_span(text)
            if net:
                excluded.append((0, net.end()))
                target = net.group(2)
            elif assignment:
                excluded.append(assignment[:2])
                target = assignment[2]
            elif IF_HEAD.match(text):
                target = ""

            fault = pick_fault(line, text, excluded)
            if fault is not None:
                name, old, new = fault
                kind = classify(unit, name, target, text)
                if in_reset and kind == "data" and not RESET_IF.match(text):
                    continue
                found.append({
                    "unit": unit,
                    "file": path,
                    "line": number,
                    "class": kind,
                    "old": old,
                    "new": new,
                    "target": target,
                })
            if stripped.endswith(";") or stripped.endswith("begin") or IF_HEAD.match(text):
                target = ""
    return found


def random_source(seed=SEED):
    """A fixed byte stream for shuf, made from the seed in counter mode."""
    os.makedirs(os.path.dirname(RANDOM_SOURCE), exist_ok=True)
    with open(RANDOM_SOURCE, "wb") as handle:
        for block in range(4096):
            handle.write(hashlib.sha256(seed + block.to_bytes(4, "big")).digest())
    return RANDOM_SOURCE


def shuffled(found, seed=SEED):
    """Candidates in the order shuf gives them from the seed's byte stream."""
    keys = ["%s:%d" % (entry["file"], entry["line"]) for entry in found]
    by_key = dict(zip(keys, found))
    result = subprocess.run(
        ["shuf", "--random-source=" + random_source(seed)],
        input="\n".join(keys) + "\n",
        capture_output=True,
        text=True,
        check=True,
    )
    return [by_key[key] for key in result.stdout.split()]


def draw(found):
    """Shuffle once with shuf, then take one line per unit and fill each class."""
    order = shuffled(found)

    chosen = []
    per_class = {"control": 0, "data": 0}
    per_unit = dict((unit, 0) for unit in UNITS)

    def take(entry):
        chosen.append(entry)
        per_class[entry["class"]] += 1
        per_unit[entry["unit"]] += 1

    # One line for every unit first
    for entry in order:
        if per_unit[entry["unit"]] == 0 and per_class[entry["class"]] < PER_CLASS:
            take(entry)

    # Then each class up to its share
    for entry in order:
        if entry in chosen:
            continue
        if per_class[entry["class"]] < PER_CLASS and per_unit[entry["unit"]] < PER_UNIT_MAX:
            take(entry)

    missing = [unit for unit in UNITS if per_unit[unit] == 0]
    if missing or min(per_class.values()) < PER_CLASS:
        sys.exit("draw: too few candidates (units without a line: %s)" % " ".join(missing))

    chosen.sort(key=lambda entry: (UNITS.index(entry["unit"]), entry["file"], entry["line"]))
    for number, entry in enumerate(chosen, start=1):
        entry["id"] = "m%02d" % number
    return chosen


def row_text(entry):
    fields = [entry["id"], entry["unit"], entry["file"], str(entry["line"]),
              entry["class"], entry["old"], entry["new"], "", ""]
    return "\t".join(fields)


def table_rows():
    with open(TABLE) as handle:
        return [text.rstrip("\n").split("\t") for text in handle
                if text.strip() and not text.startswith(("#", "id\t"))]


def row_commit(row_id):
    """The first commit whose table holds the row, or "" while it is uncommitted."""
    result = subprocess.run(["git", "-C", ROOT, "log", "--reverse", "--format=%H", "-G",
                             "^%s\t" % row_id, "--", os.path.relpath(TABLE, ROOT)],
                            capture_output=True, text=True)
    commits = result.stdout.split()
    return commits[0] if commits else ""


def current_places(row):
    """Lines of the working RTL that hold the line a row was drawn on.

    The drawn line is found by its text and its neighbours in the RTL of the
    row's commit, because later edits move lines. A line that is gone gives
    none, and a tie gives every line that ties.
    """
    path, number = row[2], int(row[3])
    with open(os.path.join(ROOT, path)) as handle:
        texts = handle.read().splitlines()
    commit = row_commit(row[0])
    if commit:
        result = subprocess.run(["git", "-C", ROOT, "show", "%s:%s" % (commit, path)],
                                capture_output=True, text=True)
        drawn = result.stdout.splitlines() if result.returncode == 0 else []
    else:
        drawn = texts
    if number > len(drawn):
        return []

    def score(place):
        return sum(1 for step in range(-3, 4)
                   if 0 <= place - 1 + step < len(texts) and 0 <= number - 1 + step < len(drawn)
                   and texts[place - 1 + step] == drawn[number - 1 + step])

    places = [index + 1 for index, text in enumerate(texts) if text == drawn[number - 1]]
    if not places:
        return []
    best = max(score(place) for place in places)
    return [place for place in places if score(place) == best]


def add_rows(count):
    """Draws count more rows from the working RTL and appends them to the table.

    The rules are those of the first draw: units without a row come first,
    the classes stay level and no unit passes PER_UNIT_MAX. Lines that the
    table already holds are left out, and the byte stream for shuf is seeded
    with the first new id, so a repeated add from the same table and RTL
    draws the same rows.
    """
    rows = table_rows()
    taken = set()
    for row in rows:
        for place in current_places(row):
            taken.add((row[2], place))
    found = [entry for entry in candidates() if (entry["file"], entry["line"]) not in taken]
    first_number = max(int(row[0][1:]) for row in rows) + 1
    order = shuffled(found, ADD_SEED + ("m%02d" % first_number).encode())

    per_class = {"control": 0, "data": 0}
    per_unit = dict((unit, 0) for unit in UNITS)
    for row in rows:
        per_class[row[4]] += 1
        per_unit[row[1]] += 1
    chosen = []

    def take(entry):
        chosen.append(entry)
        per_class[entry["class"]] += 1
        per_unit[entry["unit"]] += 1

    for entry in order:
        if len(chosen) < count and per_unit[entry["unit"]] == 0:
            take(entry)
    for entry in order:
        if len(chosen) == count:
            break
        if entry in chosen or per_unit[entry["unit"]] >= PER_UNIT_MAX:
            continue
        if per_class[entry["class"]] <= min(per_class.values()):
            take(entry)
    if len(chosen) < count:
        sys.exit("draw: only %d new candidates fit the rules" % len(chosen))

    chosen.sort(key=lambda entry: (UNITS.index(entry["unit"]), entry["file"], entry["line"]))
    with open(TABLE) as handle:
        text = handle.read()
    with open(TABLE, "a") as handle:
        if text and not text.endswith("\n"):
            handle.write("\n")
        for number, entry in enumerate(chosen, start=first_number):
            entry["id"] = "m%02d" % number
            handle.write(row_text(entry) + "\n")
            print("draw: added %s" % row_text(entry).rstrip("\t"))
    print("draw: %d candidates not in the table, now %d control and %d data rows" % (
        len(found), per_class["control"], per_class["data"]))
    return 0


def main():
    if "--add" in sys.argv:
        index = sys.argv.index("--add")
        if index + 1 >= len(sys.argv) or not sys.argv[index + 1].isdigit():
            print("draw: --add takes the number of rows to add", file=sys.stderr)
            return 1
        if not os.path.exists(TABLE):
            print("draw: no table to add to", file=sys.stderr)
            return 1
        return add_rows(int(sys.argv[index + 1]))

    if "--list" in sys.argv:
        found = candidates()
        for entry in found:
            print("%-5s %-7s %s:%d\t%s\t%s\t[%s]" % (
                entry["unit"], entry["class"], entry["file"], entry["line"],
                entry["old"], entry["new"], entry["target"]))
        return 0

    if os.path.exists(TABLE):
        # A drawn table is never redrawn. Its rows are checked against a draw
        # from the RTL of the commit that added it. Rows may have left the
        # table since, but none may differ.
        global SOURCE_COMMIT
        SOURCE_COMMIT = table_commit()
        if not SOURCE_COMMIT:
            print("draw: the table is not committed yet, so it cannot be checked", file=sys.stderr)
            return 1
        drawn = dict((entry["id"], row_text(entry).split("\t")[:7]) for entry in draw(candidates()))
        rows = table_rows()
        kept = [row for row in rows if row[0] in drawn]
        if any(row[:7] != drawn[row[0]] for row in kept):
            print("draw: the table differs from a fresh draw of its rows", file=sys.stderr)
            return 1
        gone = sorted(set(drawn) - set(row[0] for row in rows))
        added = len(rows) - len(kept)
        print("draw: %d rows match a draw from %s%s%s" % (
            len(kept), SOURCE_COMMIT[:7], ", left since: " + " ".join(gone) if gone else "",
            ", %d added by later draws" % added if added else ""))
        return 0
    if "--check" in sys.argv:
        print("draw: no table to check", file=sys.stderr)
        return 1

    found = candidates()
    chosen = draw(found)
    with open(TABLE, "w") as handle:
        handle.write(HEADER)
        handle.write("\t".join(COLUMNS) + "\n")
        for entry in chosen:
            handle.write(row_text(entry) + "\n")
    counts = {}
    for entry in chosen:
        counts[entry["unit"]] = counts.get(entry["unit"], 0) + 1
    print("draw: %d candidates, %d rows written to %s" % (
        len(found), len(chosen), os.path.relpath(TABLE, ROOT)))
    print("draw: " + " ".join("%s %d" % (unit, counts[unit]) for unit in UNITS))
    return 0


if __name__ == "__main__":
    sys.exit(main())
