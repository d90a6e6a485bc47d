#!/usr/bin/env python3
"""Draws mutants of RTL units into dv/mutants.tsv.

    scripts/draw_mutants.py [--count N] [--refill] UNIT=FILE[,FILE..] ..

For each unit not in the table yet, the lines of its files that hold logic
(not blank, comment, preprocessor, declaration-only or assertion lines) are
put in a random order by shuf, with a random source made from the unit's
name, so the same RTL always gives the same draw. Each drawn line gets one
fault from OPERATORS, chosen from those that fit the line by a hash of the
unit, file and line. Half of a unit's faults, rounded up, are in control
logic (a condition, case or select) and the rest in data. A fault is kept only if Verilator still accepts the
module, alone and in the register-file macro build of the whole design (a
mutant that does not build could never be killed); the draw goes on until
COUNT faults are kept or the lines run out.

Rows are only added, for units not drawn yet; existing rows are never
changed. With --refill a unit that has fewer than COUNT rows (one was taken
out) gets new ones: the same draw is walked again, lines already in the
table are passed over, the control and data quota counts the rows that stay,
and numbering goes on after the unit's highest number, or from FIRST_ID so
that the number of a row taken out is not given again. Columns: id, unit, file, line, kind (control or data), old line,
new line, test (the test module that kills it, filled in by hand).
"""

import argparse
import hashlib
import os
import re
import shutil
import subprocess
import sys
import tempfile
from pathlib import Path

REPO = Path(__file__).resolve().parent.parent
# the rtl/ folder (RTL_DIR) and the table (JTG_MUTANTS_TSV) may be set apart
RTL_DIR = (REPO / os.environ.get("RTL_DIR", "rtl")).resolve()
ROOT = RTL_DIR.parent
TABLE = (REPO / os.environ.get("JTG_MUTANTS_TSV", "dv/mutants.tsv")).resolve()
COLUMNS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]


# --- faults ---------------------------------------------------------------------
# Each operator maps a line (comments and strings blanked) to the faults it
# can make there: (start, end, replacement).

def _sub(pattern, replacement, brackets_ok=True, parens_only=False):
    regex = re.compile(pattern)

    def find(code):
        out = []
        for match in regex.finditer(code):
            depth_paren, depth_bracket = nesting(code, match.start())
            if not brackets_ok and depth_bracket:
                continue
            if parens_only and not depth_paren:
                continue
            out.append((match.start(), match.end(), replacement))
        return out
    return find


def nesting(code, pos):
    paren = bracket = 0
    for ch in code[:pos]:
        paren += (ch == "(") - (ch == ")")
        bracket += (ch == "[") - (ch == "]")
    return paren, bracket


def _plus_one(code):
    return [(m.start(1), m.end(1), "2")
            for m in re.finditer(r"\+\s*(1)(?![\w'.])", code)]


def _index_off_by_one(code):
    return [(m.start(1), m.end(1), m.group(1) + " + 1'b1")
            for m in re.finditer(r"\w\[\s*([A-Za-z_]\w*)\s*\]", code)]


def _force_condition(value):
    def find(code):
        out = []
        for match in re.finditer(r"\bif\s*\(", code):
            start = match.end()
            depth = 1
            for pos in range(start, len(code)):
                depth += (code[pos] == "(") - (code[pos] == ")")
                if depth == 0:
                    if code[start:pos].strip() not in ("1'b0", "1'b1"):
                        out.append((start, pos, value))
                    break
        return out
    return find


OPERATORS = [
    ("eq-to-ne", _sub(r"(?<![=!<>])==(?!=)", "!=")),
    ("ne-to-eq", _sub(r"!=(?!=)", "==")),
    ("lt-to-le", _sub(r"(?<![<])<(?![<=])", "<=")),
    ("le-to-lt", _sub(r"(?<![<])<=", "<", parens_only=True)),
    ("gt-to-ge", _sub(r"(?<![-=>])>(?![>=])", ">=")),
    ("ge-to-gt", _sub(r"(?<![>])>=", ">")),
    ("and-to-or", _sub(r"&&", "||")),
    ("or-to-and", _sub(r"\|\|", "&&")),
    ("band-to-bor", _sub(r"(?<![&~])&(?![&=])", "|")),
    ("bor-to-band", _sub(r"(?<![|~])\|(?![|=])", "&")),
    ("plus-to-minus", _sub(r"(?<![+])\+(?![+:=])", "-", brackets_ok=False)),
    ("minus-to-plus", _sub(r"(?<![-])-(?![-:>=])", "+", brackets_ok=False)),
    ("plus-one-to-two", _plus_one),
    ("bit-0-to-1", _sub(r"1'b0", "1'b1")),
    ("bit-1-to-0", _sub(r"1'b1", "1'b0")),
    ("drop-not", _sub(r"(?<![\^])~(?![&|\^])", "")),
    ("force-if-true", _force_condition("1'b1")),
    ("force-if-false", _force_condition("1'b0")),
    ("index-plus-one", _index_off_by_one),
]

DECLARATION_WORDS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "genvar", "parameter",
    "localparam", "typedef", "input", "output", "inout", "import", "export", "module",
    "endmodule", "package", "endpackage", "function", "endfunction", "task", "endtask",
    "struct", "enum", "union", "interface", "endinterface", "modport", "automatic",
    "static", "const", "var", "signed", "unsigned", "shortint", "longint",
}
ASSERTION = re.compile(
    r"\b(assert|assume|cover|restrict|property|endproperty|sequence|endsequence)\b"
    r"|\$(error|fatal|warning|info|display|write)\b|\|->|\|=>|disable\s+iff")
TYPED_DECLARATION = re.compile(
    r"^[A-Za-z_]\w*(::\w+)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*"
    r"(\s*,\s*[A-Za-z_]\w*(\s*\[[^\]]*\])*)*\s*[;,]?$")
CONTROL = re.compile(r"\b(if|case|casez|casex|unique|priority|while|for)\b|\?")


def code_lines(text):
    """(line number, text, code) of each line, code with comments and strings blanked."""
    out = []
    in_block = False
    for number, line in enumerate(text.splitlines(), 1):
        code = []
        i = 0
        while i < len(line):
            if in_block:
                end = line.find("*/", i)
                if end < 0:
                    code.append(" " * (len(line) - i))
                    i = len(line)
                else:
                    code.append(" " * (end + 2 - i))
                    i = end + 2
                    in_block = False
            elif line.startswith("//", i):
                code.append(" " * (len(line) - i))
                i = len(line)
            elif line.startswith("/*", i):
                in_block = True
            elif line[i] == '"':
                end = line.find('"', i + 1)
                end = len(line) - 1 if end < 0 else end
                code.append('"' + " " * (end - i - 1) + '"')
                i = end + 1
            else:
                code.append(line[i])
                i += 1
        out.append((number, line, "".join(code)))
    return out


def is_candidate(line, code):
    stripped = code.strip()
    if not stripped or "\t" in line or "\\" in line:
        return False
    if stripped.startswith("`") or ASSERTION.search(code):
        return False
    first = re.match(r"[A-Za-z_]\w*", stripped)
    if first and first.group(0) in DECLARATION_WORDS:
        return False
    if TYPED_DECLARATION.match(stripped) and not re.match(r"(return|assign)\b", stripped):
        return False
    # loop headers run over elaboration constants, so a fault there only
    # indexes past an array end and says nothing about the tests
    if re.match(r"for\b", stripped):
        return False
    return True


def faults(code):
    out = []
    for name, find in OPERATORS:
        for start, end, new in find(code):
            out.append((name, start, end, new))
    return out


# --- draw ---------------------------------------------------------------------

def random_source(unit, path):
    """A fixed byte stream for shuf, made from the unit's name."""
    blocks = [hashlib.sha256(f"jtg-mutants:{unit}:{i}".encode()).digest() for i in range(4096)]
    path.write_bytes(b"".join(blocks))


def shuffled(items, unit, work):
    listing = work / f"{unit}.lines"
    source = work / f"{unit}.random"
    listing.write_text("".join(f"{item}\n" for item in items))
    random_source(unit, source)
    out = subprocess.run(["shuf", f"--random-source={source}", str(listing)],
                         capture_output=True, text=True, check=True)
    return out.stdout.split()


def module_name(text):
    found = re.search(r"^\s*module\s+(?:automatic\s+)?([A-Za-z_]\w*)", text, re.M)
    return found.group(1) if found else None


def make_variable(name):
    out = subprocess.run(["make", "-s", "--no-print-directory", "-C", str(REPO), f"print-{name}"],
                         capture_output=True, text=True, check=True)
    return out.stdout.split()


def builds(rel, mutated_text, work):
    """Whether Verilator still takes the module of the file with the fault, and the macro build."""
    name = module_name(mutated_text)
    if name is None:
        return False
    copy = work / "tree"
    if copy.exists():
        shutil.rmtree(copy)
    shutil.copytree(RTL_DIR, copy / "rtl")
    (copy / rel).write_text(mutated_text)
    base = ["verilator", "--lint-only", "rtl/lint.vlt", "-f", "rtl/jtg_top.f"]
    cmd = base + ["--top-module", name]
    if f"{rel}\n" not in (copy / "rtl" / "jtg_top.f").read_text() + "\n":
        cmd.append(rel)
    if subprocess.run(cmd, cwd=copy, capture_output=True).returncode != 0:
        return False
    values = make_variable("MACRO_CONFIG")[0].split("_")
    params = [f"-G{key}={value}" for key, value in zip(make_variable("PARAM_NAMES"), values)]
    macros = sorted(str(path) for path in (REPO / "syn" / "asap7_macros").glob("*.sv"))
    cmd = base + ["--top-module", make_variable("TOP")[0], "-DJTG_ASAP7_MACROS"] + params + macros
    return subprocess.run(cmd, cwd=copy, capture_output=True).returncode == 0


def draw(unit, files, count, next_id, work, kept=()):
    candidates = {}
    texts = {}
    for rel in files:
        path = ROOT / rel
        if not path.is_file():
            sys.exit(f"draw_mutants: {rel} does not exist")
        texts[rel] = path.read_text()
        for number, line, code in code_lines(texts[rel]):
            if is_candidate(line, code) and faults(code):
                candidates[f"{rel}:{number}"] = (rel, number, line, code)
    # half of each unit's faults, rounded up, go to control logic
    quota = {"control": (count + 1) // 2, "data": count // 2}
    for row in kept:
        quota[row[4]] -= 1
    taken = {f"{row[2]}:{row[3]}" for row in kept}
    rows = []
    for key in shuffled(list(candidates), unit, work):
        if len(rows) + len(kept) >= count:
            break
        if key in taken:
            continue
        rel, number, line, code = candidates[key]
        options = faults(code)
        pick = int(hashlib.sha256(f"{unit}:{key}".encode()).hexdigest()[:8], 16) % len(options)
        name, start, end, new = options[pick]
        kind = "control" if CONTROL.search(code) or name.startswith("force-if") else "data"
        if quota[kind] == 0:
            continue
        mutated = line[:start] + new + line[end:]
        lines = texts[rel].splitlines(keepends=True)
        lines[number - 1] = mutated + "\n"
        if not builds(rel, "".join(lines), work):
            print(f"draw_mutants: {key}: {name} does not build; next line")
            continue
        quota[kind] -= 1
        rows.append([f"{unit}.{next_id + len(rows):02d}", unit, rel, str(number), kind,
                     line.strip(), mutated.strip(), ""])
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--count", type=int, default=10, help="mutants a unit (10)")
    parser.add_argument("--refill", action="store_true",
                        help="add rows to drawn units that hold fewer than COUNT")
    parser.add_argument("--first-id", type=int, help="number of the first added row")
    parser.add_argument("units", nargs="+", metavar="UNIT=FILE[,FILE..]")
    args = parser.parse_args()
    if not TABLE.exists():
        TABLE.write_text("\t".join(COLUMNS) + "\n")
    header, *existing = [row.split("\t") for row in TABLE.read_text().splitlines()]
    if header != COLUMNS:
        sys.exit(f"draw_mutants: {TABLE} does not start with the columns {COLUMNS}")
    drawn = {row[1] for row in existing}
    work = Path(tempfile.mkdtemp(prefix="draw_mutants."))
    try:
        for spec in args.units:
            unit, _, files = spec.partition("=")
            if not files or not re.fullmatch(r"[A-Za-z_]\w*", unit):
                sys.exit(f"draw_mutants: write UNIT=FILE[,FILE..], not {spec!r}")
            kept = [row for row in existing if row[1] == unit]
            first = 1
            if unit in drawn and not args.refill:
                print(f"draw_mutants: {unit} is drawn already; its rows stay as they are")
                continue
            if kept:
                first = args.first_id or max(int(row[0].rsplit(".", 1)[1]) for row in kept) + 1
            rows = draw(unit, files.split(","), args.count, first, work, kept)
            with open(TABLE, "a") as table:
                for row in rows:
                    table.write("\t".join(row) + "\n")
            drawn.add(unit)
            print(f"draw_mutants: {unit}: {len(rows)} mutants added to {TABLE}")
    finally:
        shutil.rmtree(work)


if __name__ == "__main__":
    main()
