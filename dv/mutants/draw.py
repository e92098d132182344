#!/usr/bin/env python3
"""Draws RTL lines with shuf and appends one fault per line to mutants.tsv."""

import argparse
import difflib
import hashlib
import re
import subprocess
import sys
import tempfile
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
TABLE = Path(__file__).resolve().parent / "mutants.tsv"
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test", "in_ci", "status"]

# A line is control logic when its code (after a case label) holds a
# condition (if, case, ?), a comparison or logical operator, when it assigns a
# constant (a reset or a clear), or when the signal it assigns is named for
# control by one of these words. Every other line is data. The reset test
# itself is never drawn, because every test catches a fault there.
CONTROL_WORDS = (
    "valid", "en", "enable", "state", "count", "cnt", "ready", "req", "ack", "flag", "sel", "busy",
    "start", "done", "last", "stall", "load", "ptr", "slip", "lock", "sync", "erase", "freeze",
    "arm", "irq", "event", "err", "pending", "active", "full", "empty", "overflow", "hold",
)

SKIP_LINE = re.compile(
    r"^(module|endmodule|input|output|inout|parameter|`|begin\b|end\b|endcase|endgenerate|"
    r"endfunction|generate|function|genvar|integer|always|initial|else\s*(begin)?$|\.|\)|default\s*:\s*(begin)?$)"
)
DECLARATION = re.compile(r"^(wire|reg)\b[^=]*;$")
RESET_TEST = re.compile(r"^if\s*\(\s*(!\s*rst_n|~\s*rst_n|rst_n\s*==\s*1'b0)\s*\)")
NBA_TARGET = re.compile(r"^([A-Za-z_][\w.]*(\s*\[[^\]]*\])*|\{[^}]*\})\s*<=\s*")
ASSIGN_TARGET = re.compile(r"^(assign\s+)?([A-Za-z_][\w.]*(\s*\[[^\]]*\])*|\{[^}]*\})\s*=(?!=)\s*")
LITERAL = r"(\d+'[bdhoBDHO][0-9a-fA-FxXzZ_]+|'[01]|\d+|\{[^{}]*\{[^{}]*\}\}|[A-Z][A-Z0-9_]*)"


def split_comment(code):
    index = code.find("//")
    return (code, "") if index < 0 else (code[:index].rstrip(), code[index:])


def body_start(code):
    """Index after the assigned signal, so comparisons are searched on the right."""
    match = NBA_TARGET.match(code) or ASSIGN_TARGET.match(code)
    return match.end() if match else 0


def target_name(code):
    match = NBA_TARGET.match(code) or ASSIGN_TARGET.match(code)
    if not match:
        return ""
    text = match.group(2) if match.re is ASSIGN_TARGET else match.group(1)
    return re.sub(r"\[.*", "", text).strip()


def outside_brackets(code, start):
    """Positions at or after start that are not inside [ ]."""
    depth = 0
    for index, char in enumerate(code):
        if char == "[":
            depth += 1
        elif char == "]":
            depth -= 1
        elif depth == 0 and index >= start:
            yield index


def replace_at(code, index, old, new):
    return code[:index] + new + code[index + len(old):]


def op_eq(code):
    for match in re.finditer(r"(?<![=!<>])(==|!=)(?!=)", code[body_start(code):]):
        index = body_start(code) + match.start()
        return replace_at(code, index, match.group(1), "!=" if match.group(1) == "==" else "==")
    return None


LVALUE_BEFORE = re.compile(r"(?:^|\)|\belse|\bbegin|;)\s*([A-Za-z_][\w.]*(\s*\[[^\]]*\])*|\{[^}]*\})\s*$")


def is_assignment(code, index):
    """True when the <= at index assigns, as in 'if (go) q <= d;'."""
    return bool(LVALUE_BEFORE.search(code[:index]))


def op_rel(code):
    start = body_start(code)
    swap = {"<": ">=", ">=": "<", ">": "<=", "<=": ">"}
    for match in re.finditer(r"(?<![<>=!-])(<=|>=|<|>)(?![<>=])", code[start:]):
        index = start + match.start()
        if match.group(1) == "<=" and is_assignment(code, index):
            continue
        return replace_at(code, index, match.group(1), swap[match.group(1)])
    return None


def op_logic(code):
    match = re.search(r"&&|\|\|", code)
    if not match:
        return None
    return replace_at(code, match.start(), match.group(0), "||" if match.group(0) == "&&" else "&&")


def op_arith(code):
    start = body_start(code)
    positions = set(outside_brackets(code, start))
    for match in re.finditer(r"(?<=[\w)\]}])\s*([+-])(?![+:-])\s*(?=[\w({'])", code):
        index = match.start(1)
        if index in positions:
            return replace_at(code, index, match.group(1), "-" if match.group(1) == "+" else "+")
    return None


def op_bitwise(code):
    start = body_start(code)
    for match in re.finditer(r"(?<![&|])([&|])(?![&|=])", code[start:]):
        return replace_at(code, start + match.start(), match.group(1), "|" if match.group(1) == "&" else "&")
    return None


def op_shift(code):
    match = re.search(r"(?<![<>])(<<|>>)(?![<>=])", code)
    if not match:
        return None
    return replace_at(code, match.start(), match.group(1), ">>" if match.group(1) == "<<" else "<<")


def op_invert(code):
    match = re.match(r"^((?:end\s+)?(?:else\s+)?if\s*)\(", code)
    if not match:
        return None
    depth = 0
    for index in range(match.end() - 1, len(code)):
        if code[index] == "(":
            depth += 1
        elif code[index] == ")":
            depth -= 1
            if depth == 0:
                condition = code[match.end():index]
                return code[:match.end()] + "!(" + condition + ")" + code[index:]
    return None


def op_const(code):
    match = re.search(r"1'b([01])", code)
    if not match:
        return None
    return replace_at(code, match.start(), match.group(0), "1'b" + ("1" if match.group(1) == "0" else "0"))


def op_hold(code):
    match = re.match(r"^([A-Za-z_]\w*(\s*\[[^\]]*\])?)\s*<=\s*" + LITERAL + r"\s*;$", code)
    if not match:
        return None
    return f"{match.group(1)} <= {match.group(1)};"


def op_offset(code):
    start = body_start(code)
    positions = set(outside_brackets(code, start))
    for match in re.finditer(r"(?<![\w'.])(\d+)'d(\d+)|(?<![\w'.$])(\d+)(?![\w'.])", code):
        index = match.start()
        if index not in positions:
            continue
        if match.group(1):
            width, value = int(match.group(1)), int(match.group(2))
            value = value + 1 if value + 1 < (1 << width) else value - 1
            return replace_at(code, index, match.group(0), f"{width}'d{value}")
        return replace_at(code, index, match.group(3), str(int(match.group(3)) + 1))
    return None


OPERATORS = [
    ("eq", op_eq),
    ("rel", op_rel),
    ("logic", op_logic),
    ("arith", op_arith),
    ("bitwise", op_bitwise),
    ("shift", op_shift),
    ("invert", op_invert),
    ("const", op_const),
    ("hold", op_hold),
    ("offset", op_offset),
]


CASE_LABEL = re.compile(r"^[\w'{}, ]+\s*:(?!:)\s*")


def is_control(code):
    code = CASE_LABEL.sub("", code, count=1)
    body = code[body_start(code):]
    if re.match(r"^((end\s+)?else\s+)?if\b|^case\b", code) or "?" in body:
        return True
    if re.search(r"==|!=|&&|\|\||(?<![<>=])[<>](?![<>])|<=|>=|!(?!=)", body):
        return True
    if re.match(r"^" + LITERAL + r"\s*;$", body):
        return True
    words = re.split(r"_", target_name(code).lower())
    return any(word in CONTROL_WORDS for word in words)


def candidates(path, root):
    """(relative file, line number, kind, old, applicable operators) of one file."""
    rows = []
    relative = str(path.resolve().relative_to(root))
    for number, line in enumerate(path.read_text().splitlines(), 1):
        text = line.strip()
        code, comment = split_comment(text)
        if not code or SKIP_LINE.match(code) or DECLARATION.match(code) or RESET_TEST.match(code):
            continue
        mutants = []
        for name, operator in OPERATORS:
            new_code = operator(code)
            if new_code is not None and new_code != code:
                mutants.append((name, (new_code + (" " + comment if comment else "")).strip()))
        if mutants:
            kind = "control" if is_control(code) else "data"
            rows.append((relative, number, kind, text, mutants))
    return rows


def unit_of(relative):
    match = re.match(r"^rft_([a-z0-9]+)", Path(relative).name)
    return match.group(1) if match else Path(relative).stem


def random_source(seed, tag, size=1 << 20):
    """A file of bytes fixed by the seed and the tag, for shuf --random-source."""
    handle = tempfile.NamedTemporaryFile(prefix="mutants_", delete=False)
    block = hashlib.sha256(f"{seed}:{tag}".encode()).digest()
    written = 0
    while written < size:
        block = hashlib.sha256(block).digest()
        handle.write(block)
        written += len(block)
    handle.close()
    return handle.name


def shuf(items, count, seed, tag):
    if count <= 0 or not items:
        return []
    source = random_source(seed, tag)
    try:
        result = subprocess.run(
            ["shuf", "-n", str(count), f"--random-source={source}"],
            input="\n".join(items) + "\n",
            capture_output=True,
            text=True,
            check=True,
        )
    finally:
        Path(source).unlink()
    return result.stdout.splitlines()


def read_table(path):
    header, rows = [], []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            header.append(line)
            continue
        fields = line.split("\t")
        if fields == COLUMNS:
            header.append(line)
            continue
        if len(fields) != len(COLUMNS):
            raise SystemExit(f"{path}: row '{line}' does not have {len(COLUMNS)} fields")
        rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def unit_files(root, units, skip):
    """RTL files of the named units, without the skipped ones."""
    skipped = {(root / name).resolve() for name in skip}
    found = []
    for path in sorted((root / "rtl").rglob("rft_*.v")):
        if "sim" in path.relative_to(root).parts:
            continue
        if unit_of(path.name) in units and path.resolve() not in skipped:
            found.append(path)
    return found


def find_line(path, row):
    """Line number of the row's old text: its own line when that still holds
    it, else the one line of the file that does, else None."""
    if not path.is_file():
        return None
    lines = [line.strip() for line in path.read_text().split("\n")]
    number = int(row["line"])
    if number <= len(lines) and lines[number - 1] == row["old"]:
        return number
    matches = [index + 1 for index, line in enumerate(lines) if line == row["old"]]
    return matches[0] if len(matches) == 1 else None


def follow_line(root, since, row):
    """Where the row's line went since revision SINCE, by the diff of its
    file, or None when the line was changed or removed there."""
    shown = subprocess.run(["git", "-C", str(root), "show", f"{since}:{row['file']}"],
                           capture_output=True, text=True)
    path = root / row["file"]
    if shown.returncode != 0 or not path.is_file():
        return None
    before = [line.strip() for line in shown.stdout.split("\n")]
    after = [line.strip() for line in path.read_text().split("\n")]
    index = int(row["line"]) - 1
    matcher = difflib.SequenceMatcher(None, before, after, autojunk=False)
    for tag, first, last, other, _ in matcher.get_opcodes():
        if tag == "equal" and first <= index < last:
            return other + index - first + 1
    return None


def relocate(table, root, since):
    """Moves the line numbers of rows whose line moved. The old and new text
    stay as drawn, so the fault is the same. With SINCE, each line is followed
    through the diff from that revision, which also places text that occurs
    more than once in its file."""
    header, rows = read_table(table)
    moved, lost = [], []
    for row in rows:
        number = follow_line(root, since, row) if since else None
        if number is None:
            number = find_line(root / row["file"], row)
        if number is None:
            lost.append(f"{row['id']} {row['file']}:{row['line']}")
        elif number != int(row["line"]):
            moved.append(f"{row['id']} {row['file']}:{row['line']} -> {number}")
            row["line"] = str(number)
    with open(table, "w") as out:
        out.write("\n".join(header) + "\n")
        for row in rows:
            out.write("\t".join(row[column] for column in COLUMNS) + "\n")
    for line in moved:
        print("moved", line)
    for line in lost:
        print("line gone", line)
    print(f"draw: {len(moved)} rows moved, {len(lost)} lines gone")
    return 1 if lost else 0


def add_row(args, root):
    """Appends one given fault on FILE:LINE, for a row that comes back after
    its line was rewritten. The old text is the line as it stands."""
    relative, _, number = args.add.rpartition(":")
    path = (root / relative).resolve()
    if not relative or not number.isdigit() or not path.is_file():
        raise SystemExit(f"draw: --add takes FILE:LINE of a file under {root}, not '{args.add}'")
    lines = path.read_text().split("\n")
    if not 1 <= int(number) <= len(lines):
        raise SystemExit(f"draw: {relative} has no line {number}")
    old = lines[int(number) - 1].strip()
    new = args.new.strip()
    if not new or new == old:
        raise SystemExit("draw: --new must give a line that differs from the old one")
    header, rows = read_table(args.table)
    relative = str(path.relative_to(root))
    if any(row["file"] == relative and row["line"] == number for row in rows):
        raise SystemExit(f"draw: {relative}:{number} already has a row")
    next_id = max(1 + max((int(row["id"][1:]) for row in rows), default=0), args.first_id)
    kind = args.kind or ("control" if is_control(split_comment(old)[0]) else "data")
    row = [f"M{next_id:03d}", args.unit or unit_of(relative), relative, number, kind, old, new, "-", "0", "new"]
    if args.dry_run:
        print("\t".join(row))
        return 0
    with open(args.table, "a") as table:
        table.write("\t".join(row) + "\n")
    print(f"draw: added M{next_id:03d} on {relative}:{number}")
    return 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("files", nargs="*", type=Path, help="unit RTL files to draw from")
    parser.add_argument("--units", default="", help="comma-separated units (rft_UNIT*.v) to draw from")
    parser.add_argument("--skip", action="append", default=[], help="a file of those units to leave out")
    parser.add_argument("--relocate", action="store_true",
                        help="update the line numbers of rows whose line moved, and draw nothing")
    parser.add_argument("--since", metavar="REV", help="with --relocate, follow each line through the diff from REV")
    parser.add_argument("--count", type=int, default=30, help="rows to add, half control and half data")
    parser.add_argument("--seed", type=int, default=1, help="fixes the bytes that shuf draws from")
    parser.add_argument("--table", type=Path, default=TABLE)
    parser.add_argument("--root", type=Path, default=ROOT)
    parser.add_argument("--dry-run", action="store_true", help="print the rows instead of adding them")
    parser.add_argument("--first-id", type=int, default=0,
                        help="lowest id of the new rows, so that two draws made apart take separate ranges")
    parser.add_argument("--add", metavar="FILE:LINE",
                        help="append one row with the fault given by --new, and draw nothing")
    parser.add_argument("--new", default="", help="the faulted text of the --add line")
    parser.add_argument("--kind", choices=("control", "data"), help="kind of the --add row")
    parser.add_argument("--unit", default="", help="unit of the --add row, when the file name does not give it")
    args = parser.parse_args()
    root = args.root.resolve()
    if args.relocate:
        return relocate(args.table, root, args.since)
    if args.add:
        return add_row(args, root)
    files = list(args.files)
    if args.units:
        files += unit_files(root, set(args.units.split(",")), args.skip)
    if not files:
        parser.error("name files or --units to draw from")

    header, rows = read_table(args.table)
    taken = {(row["file"], int(row["line"])) for row in rows}
    pool = {"control": [], "data": []}
    details = {}
    for path in files:
        for relative, number, kind, old, mutants in candidates(path, root):
            if (relative, number) in taken:
                continue
            key = f"{relative}:{number}"
            pool[kind].append(key)
            details[key] = (relative, number, kind, old, mutants)

    control_count = args.count // 2
    drawn = shuf(pool["control"], control_count, args.seed, "control")
    drawn += shuf(pool["data"], args.count - len(drawn), args.seed, "data")
    if len(drawn) < args.count:
        rest = [key for key in pool["control"] if key not in drawn]
        drawn += shuf(rest, args.count - len(drawn), args.seed, "control-rest")
    if len(drawn) < args.count:
        print(f"draw: only {len(drawn)} candidate lines for {args.count} rows", file=sys.stderr)

    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    next_id = max(next_id, args.first_id)
    added = []
    for key in drawn:
        relative, number, kind, old, mutants = details[key]
        names = [name for name, _ in mutants]
        choice = shuf(names, 1, args.seed, key)[0]
        new = dict(mutants)[choice]
        added.append([f"M{next_id:03d}", unit_of(relative), relative, str(number), kind, old, new, "-", "0", "new"])
        next_id += 1

    lines = ["\t".join(fields) for fields in added]
    if args.dry_run:
        print("\n".join(lines))
        return 0
    with open(args.table, "a") as table:
        for line in lines:
            table.write(line + "\n")
    print(f"draw: added {len(added)} rows to {args.table}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
