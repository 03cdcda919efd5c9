#!/usr/bin/env python3
"""Draw RTL lines for mutation testing with shuf and append them to mutants.tsv."""

import argparse
import difflib
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
TABLE = HERE / "mutants.tsv"
REMOVED = HERE / "removed.tsv"
UNITS = ["mem", "array", "axi", "regs", "ingress", "snoop", "bank"]
TESTS = {"mem": "sram", "array": "array", "axi": "axi", "regs": "regs",
         "ingress": "ingress", "snoop": "ingress", "bank": "bank"}
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "test",
           "class", "active", "waiver"]

HEADER = """\
# Deliberate test bugs. Every row is a fault planted on purpose, for mutation testing
# only. run.py applies it to a copy of the RTL under build/mutants and never to rtl/.
# Drawn by draw.py: shuf --random-source over the control and the datapath lines,
# {rule}
"""

LINES_AT = re.compile(r"^# Line numbers refer to commit (\w+)\.$")

REDRAW_RULE = ("a drawn line that no operator fits is skipped and the next line of the "
               "same shuffled pool is taken.")

CONTROL_NAME = re.compile(
    r"state|valid|ready|_en$|^en$|enable|count|ptr|busy|pending|grant|req|ack|stall|"
    r"hold|full|empty|done|hit|match|sel|wake|nack|retry|take|load|push|pop|last|first|"
    r"lock|block|hazard|wait|idle|active|start|error|irq|commit|retire|fire|partial|"
    r"dirty|allow|need|legal|known|head|tail|pointer|sent|running|setup|_we$|^we$|"
    r"read$|write$")

# Comparisons, boolean logic and single-bit constants on the right-hand side
CONTROL_VALUE = re.compile(r"==|!=|[^<]<[^<=]|[^>]>[^>=]|>=|&&|\|\||^\s*!|^\s*1'b[01];")

SKIP_START = re.compile(
    r"(module|endmodule|import|input|output|inout|parameter|localparam|typedef|genvar|"
    r"package|endpackage|endfunction|task|endtask|endcase|logic|wire|reg|bit|int|"
    r"integer|byte|struct|enum|union|begin|end|else|default:\s*begin)\b")

KEYWORDS = {"return", "else", "if", "case", "unique", "priority", "for", "assign",
            "begin", "end", "default"}

DECLARATION = re.compile(
    r"^([\w]+(::\w+)?)(\s*\[[^\]]*\])*\s+\w+(\s*\[[^\]]*\])*(\s*,\s*\w+)*\s*(;|=)")

BLOCK_START = re.compile(r"^(always|function|initial)(_ff|_comb|_latch)?\b")


# Line scanner

def code_part(text):
    return text.split("//", 1)[0].rstrip()


def depth_changes(text):
    return sum(text.count(c) for c in "([{") - sum(text.count(c) for c in ")]}")


def words(text, word):
    return len(re.findall(rf"\b{word}\b", text))


def assignment_span(code):
    """Index range of the statement's assignment operator, or None."""
    depth = 0
    start = 0
    head = re.match(r"\s*(end\s+)?(else\s+)?if\s*\(", code)
    if head:
        start = matching_paren(code, head.end() - 1)
        if start is None:
            return None
    label = re.match(r"\s*([\w']+(::\w+)*(\s*,\s*[\w']+(::\w+)*)*|default)\s*:(?!:)\s",
                     code[start:])
    if label and "?" not in label.group(0):
        start += label.end()
    i = start
    while i < len(code):
        c = code[i]
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
        elif depth == 0:
            two = code[i:i + 2]
            if two == "<=" or (two[:1] in "|&^+-" and two[1:] == "="):
                return (i, i + 2)
            if c == "=" and code[i - 1] not in "=!<>" and code[i + 1:i + 2] != "=":
                return (i, i + 1)
        i += 1
    return None


def value_part(code):
    span = assignment_span(code)
    return code[span[1]:] if span else code


def matching_paren(code, open_index):
    depth = 0
    for i in range(open_index, len(code)):
        if code[i] == "(":
            depth += 1
        elif code[i] == ")":
            depth -= 1
            if depth == 0:
                return i + 1
    return None


def lhs_names(code):
    span = assignment_span(code)
    if not span:
        return []
    lhs = re.sub(r"^\s*(assign\s+)?", "", code[:span[0]])
    lhs = re.sub(r"\[[^\]]*\]", "", lhs)
    return [name.split(".")[-1] for name in re.findall(r"[\w.]+", lhs)]


def statement_kind(code):
    """"condition", the assigned names, or None for a line that is no statement."""
    if re.search(r"\$(fatal|error|warning|display|info)", code):
        return None
    # A loop bound past the end of an array is dropped by elaboration
    if code.startswith((".", "for ")) or code in ("begin", "end", "else"):
        return None
    body = re.sub(r"^end\s+", "", code)
    if re.fullmatch(r"[\w:', ]+:\s*begin", body):
        return None
    if re.match(r"(else\s+)?(if|while)\b|(unique\s+|priority\s+)?case\b", body):
        return "condition"
    if not code.startswith("assign ") and SKIP_START.match(body):
        return None
    first = DECLARATION.match(body)
    if first and first.group(1) not in KEYWORDS:
        return None
    return lhs_names(code)


def statement_lines(path):
    """Yield (number, text, class) for every mutable statement line of one file."""
    in_comment = False
    ifdef_depth = 0
    block = None
    block_depth = 0
    pending = None
    pending_depth = 0
    for number, text in enumerate(path.read_text().splitlines(), 1):
        stripped = text.strip()
        if in_comment or stripped.startswith("/*"):
            in_comment = "*/" not in stripped
            continue
        if re.match(r"`(ifdef|ifndef)\b", stripped):
            ifdef_depth += 1
            continue
        if re.match(r"`endif\b", stripped):
            ifdef_depth -= 1
            continue
        code = code_part(stripped)
        if not code or ifdef_depth or code.startswith("`"):
            continue

        # Procedural blocks
        start = BLOCK_START.match(code)
        if block is None and start:
            block = start.group(1)
            block_depth = words(code, "begin") - words(code, "end")
            continue
        if block:
            block_depth += words(code, "begin") + words(code, "case")
            block_depth -= words(code, "end") + words(code, "endcase")
            if code.startswith("endfunction") or block != "function" and block_depth <= 0:
                block = None
                continue
            if block == "initial":
                continue
        elif pending is None and not code.startswith("assign "):
            continue

        # Statements and their continuation lines
        if pending is None:
            kind = statement_kind(code)
            if kind is None:
                continue
            pending_depth = 0
        else:
            kind = pending
        pending_depth += depth_changes(code)
        done = code.endswith((";", "begin")) or kind == "condition"
        pending = None if pending_depth <= 0 and done else kind

        if kind == "condition" or any(CONTROL_NAME.search(name.lower()) for name in kind):
            line_class = "control"
        elif CONTROL_VALUE.search(value_part(code)):
            line_class = "control"
        else:
            line_class = "datapath"
        yield number, text, line_class


# Operators, each rewriting the first place on the line where it fits

def protected_end(code):
    span = assignment_span(code)
    return span[1] if span else 0


def op_invert(code):
    head = re.match(r"(\s*(end\s+)?(else\s+)?if\s*)\(", code)
    if not head:
        return None
    close = matching_paren(code, head.end() - 1)
    if close is None:
        return None
    return f"{head.group(1)}(!{code[head.end() - 1:close]}){code[close:]}"


def regex_swap(code, pattern, table):
    start = protected_end(code)
    for match in re.finditer(pattern, code):
        if match.start() >= start:
            return code[:match.start()] + table[match.group(0)] + code[match.end():]
    return None


def op_equality(code):
    return regex_swap(code, r"(?<![=!<>])(==|!=)(?!=)", {"==": "!=", "!=": "=="})


def op_logical(code):
    return regex_swap(code, r"&&|\|\|", {"&&": "||", "||": "&&"})


def op_constant(code):
    return regex_swap(code, r"(?<![\w'])1'b[01](?!\w)", {"1'b1": "1'b0", "1'b0": "1'b1"})


def op_off_by_one(code):
    start = protected_end(code)
    for match in re.finditer(r"(?<=[+-] )(?:(\d+)'([bdh]))?1(?![\w'.])", code):
        before = code[:match.start()]
        if match.start() < start or before.count("[") > before.count("]") or \
                code[match.end():].startswith(")'"):
            continue
        size = match.group(1)
        value = "2" if size is None else f"{max(int(size), 2)}'d2"
        return code[:match.start()] + value + code[match.end():]
    return None


def op_relational(code):
    span = assignment_span(code)
    table = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}
    i = span[1] if span else 0
    while i < len(code):
        c = code[i]
        if c in "<>":
            if code[i + 1:i + 2] == c:
                i += 3
                continue
            if code[i - 1:i] in "-=" and i > 0 and c == ">":
                i += 1
                continue
            token = code[i:i + 2] if code[i + 1:i + 2] == "=" else c
            return code[:i] + table[token] + code[i + len(token):]
        i += 1
    return None


def operand_end(code, index):
    i = index
    while i < len(code) and code[i] in "~!-":
        i += 1
    if i < len(code) and code[i] in "({":
        return skip_group(code, i)
    match = re.match(r"[\w$.']+(::\w+)*", code[i:])
    if not match:
        return None
    i += match.end()
    while i < len(code) and code[i] in "[(.":
        if code[i] == ".":
            match = re.match(r"\.\w+", code[i:])
            i += match.end() if match else 1
        else:
            i = skip_group(code, i)
            if i is None:
                return None
    return i


def skip_group(code, index):
    pairs = {"(": ")", "[": "]", "{": "}"}
    depth = 0
    for i in range(index, len(code)):
        if code[i] in pairs:
            depth += 1
        elif code[i] in pairs.values():
            depth -= 1
            if depth == 0:
                return i + 1
    return None


def op_drop_term(code):
    start = protected_end(code)
    for match in re.finditer(r"(?<=\S) ([&|^]) (?=\S)", code):
        if match.start() < start:
            continue
        end = operand_end(code, match.end())
        if end is None:
            continue
        rest = code[end:].lstrip()
        if rest[:1] in ("", ";", ")", ",", "}", "]", "?", ":") or \
                rest[:2] == match.group(1) + " ":
            return code[:match.start()] + code[end:]
    return None


def op_ternary(code):
    start = protected_end(code)
    question = code.find(" ? ", start)
    if question < 0:
        return None
    depth = 0
    nest = 0
    colon = None
    i = question + 3
    while i < len(code):
        c = code[i]
        if code[i:i + 2] == "::":
            i += 2
            continue
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
            if depth < 0:
                break
        elif depth == 0 and c == "?":
            nest += 1
        elif depth == 0 and c == ":":
            if colon is None and nest == 0:
                colon = i
            elif nest:
                nest -= 1
        elif depth == 0 and c in ";," and colon is not None:
            break
        i += 1
    else:
        if not code.endswith(";"):
            return None
    if colon is None:
        return None
    end = i
    true_arm = code[question + 3:colon].strip()
    false_arm = code[colon + 1:end].strip()
    if not true_arm or not false_arm or true_arm == false_arm:
        return None
    return f"{code[:question]} ? {false_arm} : {true_arm}{code[end:]}"


OPERATORS = {
    "invert-condition": op_invert,
    "swap-equality": op_equality,
    "swap-logical": op_logical,
    "flip-constant": op_constant,
    "off-by-one": op_off_by_one,
    "swap-relational": op_relational,
    "drop-term": op_drop_term,
    "swap-ternary": op_ternary,
}


def mutations(text):
    """Applicable operators and the new line text for each."""
    stripped = text.strip()
    code = code_part(stripped)
    comment = stripped[len(code):]
    found = {}
    for name, operator in OPERATORS.items():
        new = operator(code)
        if new and new != code:
            found[name] = new + comment
    return found


# Draw

def random_source(seed, path):
    with open(path, "wb") as stream:
        for block in range(1 << 15):
            stream.write(hashlib.sha256(f"{seed}:{block}".encode()).digest())


def shuffled(items, source):
    result = subprocess.run(["shuf", f"--random-source={source}"], input="\n".join(items) + "\n",
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def read_table():
    if not TABLE.exists():
        return [], []
    header, rows = [], []
    for text in TABLE.read_text().splitlines():
        if text.startswith("#"):
            header.append(text)
        elif text and not text.startswith("id\t"):
            rows.append(dict(zip(COLUMNS, text.split("\t"))))
    return header, rows


def write_table(header, rows):
    with open(TABLE, "w") as table:
        table.write("\n".join(header) + "\n")
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows:
            table.write("\t".join(row[column] for column in COLUMNS) + "\n")


def git(*arguments):
    result = subprocess.run(["git", "-C", str(ROOT)] + list(arguments),
                            capture_output=True, text=True)
    return result.stdout if result.returncode == 0 else None


def relocate(header, rows):
    """Carry every row's line number from the commit in the header to HEAD.

    A row whose line left its file, when a unit is split, follows it into the one file of
    the same folder that holds its unchanged block of code, or else its unique text.
    Rows whose line was edited or deleted since go to removed.tsv."""
    head = (git("rev-parse", "--short", "HEAD") or "").strip()
    base = next((match.group(1) for match in map(LINES_AT.match, header) if match), None)
    # Without both commits every row would look gone, so stop instead
    if not head or not base or git("rev-parse", "--verify", f"{base}^{{commit}}") is None:
        sys.exit(f"cannot follow line numbers from commit {base} to HEAD, table left as it is")

    def follow(before, path, number, text, least=1):
        after = git("show", f"HEAD:{path}")
        if after is None:
            return None
        after = after.splitlines()
        matcher = difflib.SequenceMatcher(None, before, after, autojunk=False)
        for tag, start, end, new_start, _ in matcher.get_opcodes():
            if tag == "equal" and start < number <= end and end - start >= least:
                line = new_start + number - start
                return line if after[line - 1].strip() == text else None
        return None

    kept, gone = [], []
    for row in rows:
        before = git("show", f"{base}:{row['file']}")
        before = before.splitlines() if before is not None else None
        number = int(row["line"])
        line = follow(before, row["file"], number, row["old"]) if before else None
        if line is None and before:
            folder = str(Path(row["file"]).parent)
            changed = (git("diff", "--name-only", base, "HEAD", "--", folder) or "").split()
            # A lone common line is no evidence of a move, so ask for a block of five
            found = [(path, follow(before, path, number, row["old"], 5))
                     for path in changed if path != row["file"] and path.endswith(".sv")]
            found = [(path, line) for path, line in found if line]
            # Failing that, a line whose text occurs once in those files is taken as moved
            if not found:
                found = [(path, number + 1) for path in changed
                         if path != row["file"] and path.endswith(".sv")
                         for number, text in enumerate(
                             (git("show", f"HEAD:{path}") or "").splitlines())
                         if text.strip() == row["old"]]
            if len(found) == 1:
                print(f"{row['id']} follows its line to {found[0][0]}")
                row["file"], line = found[0]
        if line:
            row["line"] = str(line)
            kept.append(row)
        else:
            gone.append(row)
    if gone:
        new_file = not REMOVED.exists()
        with open(REMOVED, "a") as removed:
            if new_file:
                removed.write("id\tfile\tline\told\treason\n")
            for row in gone:
                removed.write(f"{row['id']}\t{row['file']}\t{row['line']}\t{row['old']}\t"
                              f"line edited or deleted between {base} and {head}\n")
                print(f"{row['id']} moved to removed.tsv, its line is gone")
    header = [text for text in header if not LINES_AT.match(text)]
    return header + [f"# Line numbers refer to commit {head}."], kept


def unit_of(path):
    return path.relative_to(ROOT / "rtl").parts[0]


def test_of(path):
    unit = unit_of(path)
    if unit == "array" and path.name.startswith("fl2_secded"):
        return "secded"
    return TESTS[unit]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--seed", default="faridabad-l2-mutants-1")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--active", default="", help="comma-separated tests that pass now")
    parser.add_argument("--list", action="store_true", help="print the candidate pools only")
    parser.add_argument("--relocate", action="store_true",
                        help="only follow the table's line numbers to HEAD")
    args = parser.parse_args()

    header, rows = read_table()
    if rows and not args.list:
        header, rows = relocate(header, rows)
    if args.relocate:
        write_table(header, rows)
        return 0

    files = sorted(path for unit in UNITS for path in (ROOT / "rtl" / unit).glob("*.sv")
                   if not path.name.endswith("_sva.sv"))
    pools = {"control": [], "datapath": []}
    texts = {}
    for path in files:
        relative = path.relative_to(ROOT).as_posix()
        for number, text, line_class in statement_lines(path):
            key = f"{relative}:{number}"
            pools[line_class].append(key)
            texts[key] = (path, text)
    if args.list:
        for line_class, keys in pools.items():
            for key in keys:
                print(line_class, key, texts[key][1].strip(), sep="\t")
        return 0

    # Line numbers must match HEAD, so the RTL may hold no uncommitted edits
    if rows and git("status", "--porcelain", "--", "rtl"):
        sys.exit("rtl/ has uncommitted edits, commit or move them before a draw")

    taken = {f"{row['file']}:{row['line']}" for row in rows}
    covered = {row["unit"] for row in rows}
    active = set(filter(None, args.active.split(",")))
    # Keep the whole table half control
    control = (len(rows) + args.count) // 2 - sum(row["class"] == "control" for row in rows)
    control = min(args.count, max(0, control))
    quota = {"control": control, "datapath": args.count - control}
    picked, skipped = [], []

    with tempfile.NamedTemporaryFile() as source:
        random_source(args.seed, source.name)
        order = {name: shuffled(keys, source.name) for name, keys in pools.items()}

    def take(line_class, wanted_unit=None):
        for key in order[line_class]:
            path, text = texts[key]
            if key in taken or wanted_unit and unit_of(path) != wanted_unit:
                continue
            taken.add(key)
            if mutations(text):
                picked.append((line_class, key))
                quota[line_class] -= 1
                return True
            skipped.append(key)
        return False

    # One control and one datapath line for every unit not yet in the table
    for unit in UNITS:
        if unit not in covered:
            for line_class in pools:
                take(line_class, unit)
    for line_class in pools:
        while quota[line_class] > 0 and take(line_class):
            pass

    used = [row["id"] for row in rows]
    if REMOVED.exists():
        used += [text.split("\t")[0] for text in REMOVED.read_text().splitlines()[1:]]
    next_id = 1 + max((int(name[1:]) for name in used), default=0)
    new_rows = []
    for line_class, key in sorted(picked, key=lambda item: (
            UNITS.index(unit_of(texts[item[1]][0])), item[1].split(":")[0],
            int(item[1].split(":")[1]))):
        path, text = texts[key]
        found = mutations(text)
        names = sorted(found)
        with tempfile.NamedTemporaryFile() as source:
            random_source(f"{args.seed}:{key}", source.name)
            operator = shuffled(names, source.name)[0]
        test = test_of(path)
        new_rows.append({
            "id": f"m{next_id:02d}", "unit": unit_of(path), "file": key.split(":")[0],
            "line": key.split(":")[1], "old": text.strip(), "new": found[operator],
            "operator": operator, "test": test, "class": line_class,
            "active": "yes" if test in active else "no", "waiver": "-"})
        next_id += 1

    commit = (git("rev-parse", "--short", "HEAD") or "unknown").strip()
    if not header:
        header = HEADER.format(rule=REDRAW_RULE).splitlines()
        header.append(f"# Line numbers refer to commit {commit}.")
    count = f"{len(new_rows)} row" + ("" if len(new_rows) == 1 else "s")
    header.insert(-1, f"# Draw with seed {args.seed} on commit {commit}: {count}, "
                  f"{len(skipped)} drawn lines skipped because no operator fits.")
    write_table(header, rows + new_rows)
    for key in skipped:
        print(f"skipped, no operator fits: {key}: {texts[key][1].strip()}")
    print(f"added {len(new_rows)} rows to {TABLE.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
