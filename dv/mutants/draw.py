#!/usr/bin/env python3
"""Draw the lines of the mutant table and pick each line's fault.

The candidate lines are the logic lines of the units' RTL at one commit:
statements and conditions inside always blocks, functions and assign
statements that hold a place where one of OPERATORS applies. Declarations,
comments, port lists, instance connections, assertions, generate headers and
the packages (constants and generated tables) and the reset conditions are left
out. shuf draws from
the control and the datapath lists with a fixed random source, and each drawn
line takes the operator at the first place on it where one applies, outside
the target of an assignment.

The first draw writes table.csv and README.rst. A later draw (--add) only
appends rows, drawn from the lines not yet in the table.
"""

import argparse
import csv
import pathlib
import re
import subprocess
import sys
import textwrap

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parent.parent
TABLE = HERE / "table.csv"
README = HERE / "README.rst"
RANDOM_SOURCE = HERE / "random_source.bin"
COLUMNS = ["id", "unit", "class", "file", "line", "old", "new", "test", "equivalence", "waiver"]
PER_CLASS = 15

# unit test and RTL files of each unit
CONTROL = {
    "regs": ["dpq_regs"],
    "sched": ["dpq_sched", "dpq_sched_deficit", "dpq_sched_fetch", "dpq_sched_order"],
    "cpl": ["dpq_cpl"],
    "dma": ["dpq_dma_rd", "dpq_dma_rd_fifo", "dpq_dma_wr"],
    "keystore": ["dpq_keystore"],
    "seq": ["dpq_seq", "dpq_seq_ctx", "dpq_seq_decode", "dpq_seq_route", "dpq_seq_issue",
            "dpq_seed"],
}
DATAPATH = {
    "keccak": ["dpq_keccak", "dpq_keccak_round"],
    "sampler": ["dpq_sampler"],
    "poly": ["dpq_poly", "dpq_butterfly", "dpq_modmul"],
    "codec": ["dpq_codec", "dpq_codec_lane", "dpq_codec_rspq"],
    "spad": ["dpq_spad", "dpq_spad_bank", "dpq_spad_client", "dpq_spad_fifo"],
    "ram": ["dpq_ram_1r1w", "dpq_ram_1rw"],
}

# the ML-DSA signing engine's units, drawn on their own (--block dsa)
CONTROL_DSA = {
    "dsa_regs": ["dpq_dsa_regs"],
    "dsa_dma": ["dpq_dsa_dma", "dpq_dsa_dma_rd", "dpq_dsa_dma_wr", "dpq_dsa_dma_pack",
                "dpq_dsa_dma_fifo"],
    "dsa_seq": ["dpq_dsa_seq", "dpq_dsa_seq_ctl", "dpq_dsa_seq_decode", "dpq_dsa_seq_queue",
                "dpq_dsa_seq_route", "dpq_dsa_seed"],
}
DATAPATH_DSA = {
    "dsa_sampler": ["dpq_dsa_sampler", "dpq_dsa_sampler_ball"],
    "dsa_poly": ["dpq_dsa_poly", "dpq_dsa_butterfly", "dpq_dsa_modmul"],
    "dsa_codec": ["dpq_dsa_codec", "dpq_dsa_codec_decompose", "dpq_dsa_codec_lane",
                  "dpq_dsa_codec_hints", "dpq_dsa_codec_pack", "dpq_dsa_codec_reader",
                  "dpq_dsa_codec_skid", "dpq_dsa_codec_unpack"],
    "dsa_spad": ["dpq_dsa_spad"],
}

# fault operators, as (name, token, replacement); a replacement of "" drops the token
OPERATORS = [
    ("eq", "==", "!="),
    ("ne", "!=", "=="),
    ("and", "&&", "||"),
    ("or", "||", "&&"),
    ("le", "<=", "<"),
    ("ge", ">=", ">"),
    ("lt", "<", "<="),
    ("gt", ">", ">="),
    ("add", "+", "-"),
    ("sub", "-", "+"),
    ("one", "1'b1", "1'b0"),
    ("zero", "1'b0", "1'b1"),
    ("fill_one", "'1", "'0"),
    ("fill_zero", "'0", "'1"),
    ("not", "!", ""),
    ("invert", "~", ""),
    ("bit_and", "&", "|"),
    ("bit_or", "|", "&"),
    ("xor", "^", "|"),
    ("shift_left", "<<", ">>"),
    ("shift_right", ">>", "<<"),
    ("index", "[i]", "[i + 1]"),
]

KEYWORDS = {
    "always", "always_ff", "always_comb", "always_latch", "assign", "begin", "end", "if",
    "else", "case", "casez", "casex", "unique", "unique0", "priority", "endcase", "default",
    "for", "foreach", "while", "return", "function", "endfunction", "automatic", "posedge",
    "negedge", "or", "logic", "bit", "int", "integer", "byte", "reg", "wire", "unsigned",
    "signed", "localparam", "parameter", "typedef", "var", "inside", "break", "continue",
    "void", "genvar", "generate", "endgenerate", "module", "endmodule", "import",
}
TYPE_WORDS = {"logic", "bit", "int", "integer", "byte", "reg", "wire", "localparam",
              "parameter", "typedef", "var", "automatic", "static", "genvar", "shortint",
              "longint"}
SKIP_WORDS = {"assert", "assume", "cover", "property", "sequence", "$error", "$fatal",
              "$display", "$warning", "$info", "$finish", "initial", "final"}
RESET_CONDITION = re.compile(r"^\s*(end\s+)?(else\s+)?if\s*\(\s*!\s*rst_n\s*\)")
HEADER_WORDS = {"if", "for", "case", "casez", "casex", "while", "foreach"}

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<based>\d[\d_]*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ?_]+)
  | (?P<unsized>'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+)
  | (?P<fill>'[01xXzZ](?![\w']))
  | (?P<number>\d[\d_]*(?:\.\d+)?)
  | (?P<name>[A-Za-z_$][\w$]*)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<op><<<=|>>>=|<<<|>>>|===|!==|==\?|!=\?|<<=|>>=|\|->|\|=>|->|==|!=|<=|>=|&&|\|\||<<|>>
          |\+\+|--|\+=|-=|\*=|/=|\+:|-:|::|~&|~\||~\^|\^~|\*\*|\#\#|'\{)
  | (?P<char>.)
""", re.VERBOSE)


class Token:
    def __init__(self, kind, text, line, start):
        self.kind = kind
        self.text = text
        self.line = line
        self.start = start
        self.end = start + len(text)
        self.logic = False
        self.lvalue = False
        self.assignment = False
        self.width = False


def strip_comments(lines):
    """Blank comments and code the synthesis build does not see, keeping columns."""
    out = []
    in_block = False
    hidden = []
    for raw in lines:
        text = list(raw)
        index = 0
        while index < len(text):
            if in_block:
                if raw.startswith("*/", index):
                    text[index] = text[index + 1] = " "
                    in_block = False
                    index += 2
                    continue
                text[index] = " "
                index += 1
            elif raw.startswith("//", index):
                for rest in range(index, len(text)):
                    text[rest] = " "
                break
            elif raw.startswith("/*", index):
                text[index] = text[index + 1] = " "
                in_block = True
                index += 2
            else:
                index += 1
        line = "".join(text)
        directive = line.strip()
        if directive.startswith("`"):
            word = directive.split()
            if word[0] in ("`ifdef", "`ifndef"):
                hidden.append(True)
            elif word[0] == "`endif" and hidden:
                hidden.pop()
            line = ""
        elif hidden:
            line = ""
        out.append(line)
    return out


def tokenize(lines):
    tokens = []
    for number, line in enumerate(lines, start=1):
        for match in TOKEN.finditer(line):
            if match.lastgroup == "space":
                continue
            tokens.append(Token(match.lastgroup, match.group(), number, match.start()))
    return tokens


def mark_regions(tokens):
    """Mark tokens inside always blocks, functions and assign statements."""
    index = 0
    count = len(tokens)
    while index < count:
        word = tokens[index].text
        if word in ("always", "always_ff", "always_comb", "always_latch"):
            index = mark_always(tokens, index)
        elif word == "assign":
            stop = index + 1
            while stop < count and tokens[stop].text != ";":
                tokens[stop].logic = True
                stop += 1
            index = stop + 1
        elif word == "function":
            stop = index
            while stop < count and tokens[stop].text != ";":
                stop += 1
            stop += 1
            while stop < count and tokens[stop].text != "endfunction":
                tokens[stop].logic = True
                stop += 1
            index = stop + 1
        else:
            index += 1


def mark_always(tokens, index):
    count = len(tokens)
    index += 1
    if index < count and tokens[index].text == "@":
        index += 1
        if index < count and tokens[index].text == "(":
            level = 0
            while index < count:
                if tokens[index].text == "(":
                    level += 1
                elif tokens[index].text == ")":
                    level -= 1
                    if level == 0:
                        index += 1
                        break
                index += 1
        else:
            index += 1
    depth = 0
    seen_begin = False
    while index < count:
        token = tokens[index]
        token.logic = True
        if token.text in ("begin", "fork"):
            depth += 1
            seen_begin = True
        elif token.text in ("end", "join", "join_any", "join_none"):
            depth -= 1
            if depth == 0:
                return index + 1
        elif token.text == ";" and not seen_begin:
            return index + 1
        index += 1
    return index


def mark_statements(tokens):
    """Tell assignment operators from comparisons and mark assignment targets."""
    stack = []
    assigned = False
    questions = 0
    previous = None
    for position, token in enumerate(tokens):
        if not token.logic:
            stack = []
            assigned = False
            questions = 0
            previous = None
            continue
        text = token.text
        if text in ("(", "[", "{", "'{"):
            stack.append((text, previous.text if previous else ""))
        elif text in (")", "]", "}"):
            opener = stack.pop() if stack else ("", "")
            if text == ")" and opener[1] in HEADER_WORDS and not stack:
                assigned = False
                questions = 0
        elif text in (";", "begin", "end", "else", "endcase", "default", "return"):
            assigned = False
            questions = 0
        elif text == "?":
            questions += 1
        elif text == ":" and not stack:
            if questions:
                questions -= 1
            else:
                assigned = False
        elif text == "=" or (text == "<=" and not stack and not assigned):
            token.assignment = True
            assigned = True
            mark_target(tokens, position)
        previous = token


def mark_widths(tokens):
    """Mark the bounds of range selects such as [WIDTH-1:0], which set a width."""
    for index, token in enumerate(tokens):
        if token.text != "[":
            continue
        level = 0
        ranged = False
        for stop in range(index, len(tokens)):
            text = tokens[stop].text
            if text in ("[", "(", "{"):
                level += 1
            elif text in ("]", ")", "}"):
                level -= 1
                if level == 0:
                    break
            elif level == 1 and text == ":":
                ranged = True
        if ranged:
            for inner in range(index, stop + 1):
                tokens[inner].width = True


def mark_target(tokens, position):
    level = 0
    index = position - 1
    while index >= 0 and tokens[index].logic:
        token = tokens[index]
        if token.text in ("]", "}"):
            level += 1
        elif token.text == ")":
            if level == 0:
                break
            level += 1
        elif token.text in ("[", "{", "(", "'{"):
            if level == 0:
                break
            level -= 1
        elif level == 0 and not (token.kind == "name" and token.text not in KEYWORDS) \
                and token.text not in (".", "::"):
            break
        token.lvalue = True
        index -= 1


def binary(tokens, index):
    if index == 0:
        return False
    before = tokens[index - 1]
    if before.kind in ("number", "based", "unsized", "fill"):
        return True
    if before.kind == "name" and before.text not in KEYWORDS:
        return True
    return before.text in (")", "]", "}")


def index_end(tokens, index):
    """End of a one-index select starting at tokens[index], or None."""
    if index == 0:
        return None
    before = tokens[index - 1]
    if not ((before.kind == "name" and before.text not in KEYWORDS) or before.text == "]"):
        return None
    level = 0
    for stop in range(index, len(tokens)):
        text = tokens[stop].text
        if text in ("[", "(", "{"):
            level += 1
        elif text in ("]", ")", "}"):
            level -= 1
            if level == 0:
                return stop if text == "]" and tokens[stop].line == tokens[index].line else None
        elif level == 1 and text in (":", "+:", "-:"):
            return None
    return None


def fault_at(tokens, index):
    """The operator that applies at tokens[index], as (name, start, end, replacement)."""
    token = tokens[index]
    text = token.text
    if token.lvalue or token.assignment or token.width:
        return None
    for name, pattern, replacement in OPERATORS:
        if name == "index":
            if text == "[":
                stop = index_end(tokens, index)
                if stop is not None:
                    return name, tokens[stop].start, tokens[stop].start, " + 1"
            continue
        if text != pattern:
            continue
        if name in ("add", "sub") and not binary(tokens, index):
            continue
        if name in ("not", "invert"):
            return name, token.start, token.end, ""
        return name, token.start, token.end, replacement
    return None


def declaration(line_tokens):
    if not line_tokens:
        return True
    first = line_tokens[0]
    if first.text in TYPE_WORDS:
        return True
    if len(line_tokens) >= 2 and first.kind == "name" and first.text not in KEYWORDS \
            and line_tokens[1].kind == "name" and line_tokens[1].text not in KEYWORDS:
        return True
    return False


def candidates(path, lines):
    """Logic lines of one file that take a fault: (line, old, new, operator)."""
    clean = strip_comments(lines)
    tokens = tokenize(clean)
    mark_regions(tokens)
    mark_statements(tokens)
    mark_widths(tokens)
    by_line = {}
    for index, token in enumerate(tokens):
        by_line.setdefault(token.line, []).append(index)
    found = []
    for number in sorted(by_line):
        indexes = by_line[number]
        line_tokens = [tokens[i] for i in indexes]
        if not all(t.logic for t in line_tokens):
            continue
        if any(t.text in SKIP_WORDS for t in line_tokens) or declaration(line_tokens):
            continue
        if RESET_CONDITION.match(clean[number - 1]):
            continue
        for index in indexes:
            fault = fault_at(tokens, index)
            if fault:
                name, start, end, replacement = fault
                raw = lines[number - 1].rstrip("\n")
                new = raw[:start] + replacement + raw[end:]
                found.append((number, raw.strip(), new.strip(), name))
                break
    return found


def git_file(commit, path):
    if commit is None:
        return (ROOT / path).read_text().splitlines()
    result = subprocess.run(["git", "show", f"{commit}:{path}"], cwd=ROOT,
                            capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def population(commit, units):
    entries = []
    for unit, modules in units.items():
        for module in modules:
            path = f"rtl/{module}.sv"
            for number, old, new, name in candidates(path, git_file(commit, path)):
                entries.append({"unit": unit, "file": path, "line": number, "old": old,
                                "new": new, "operator": name})
    return entries


def shuf(keys, count):
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={RANDOM_SOURCE}"],
                            input="".join(k + "\n" for k in keys), capture_output=True,
                            text=True, check=True)
    return result.stdout.splitlines()


def draw(commit, units, count, exclude):
    entries = [e for e in population(commit, units)
               if (e["file"], e["old"]) not in exclude]
    keyed = {f"{e['file']}:{e['line']}": e for e in entries}
    return [keyed[key] for key in shuf(list(keyed), count)], len(entries)


def write_readme(commit, sizes):
    operators = "\n".join(f"   {token:6} becomes {new}" if new else f"   {token:6} is dropped"
                           for _, token, new in OPERATORS)
    README.write_text(f"""\
Mutants
=======

The mutants are deliberate bugs planted in the RTL to check that the unit tests notice them.
Each one is a one-line change applied only to a copy of the tree under ``build/mutants/``,
never a switch or option of the product. ``make mutants`` applies each row of ``table.csv``
to its own copy, checks that the copy builds, and runs the row's test there
(``make mutants UNITS="keccak poly"`` runs the rows of some units only). A mutant is killed
when its test fails, by a check, an assertion or the testbench's watchdog. A build error or a
wall-clock time-out is no kill, and neither is a row whose test fails on the unmutated tree.

The lines were drawn at commit {commit[:12]} by this command::

   python3 dv/mutants/draw.py --commit {commit[:12]}

It lists the logic lines of each unit's RTL at that commit: statements and conditions in
always blocks, functions and assign statements on which an operator below applies, without
declarations, range bounds, assertions and reset conditions. It then draws {PER_CLASS} control
lines and {PER_CLASS} datapath lines from the two lists ({sizes[0]} and {sizes[1]} lines) with
``shuf -n {PER_CLASS} --random-source=dv/mutants/random_source.bin`` (GNU coreutils 9.7).
Each line takes the operator at the first place on it where one applies, outside the target
of an assignment. At one place the operators are tried in this order:

.. code-block:: none

{operators}

``random_source.bin`` is 64 KiB of SHAKE-256 output, made by this command::

   python3 -c "import hashlib, sys; sys.stdout.buffer.write(hashlib.shake_256(b'dpq mutants').digest(65536))"

The columns of ``table.csv`` are ``id``, ``unit``, ``class`` (control or datapath), ``file``,
``line``, ``old`` and ``new`` (the line before and after the change), ``test`` (the test that
must catch it), ``equivalence`` (an eqy configuration in ``eqy/`` that proves the original and
the mutated unit equal, run by ``make mutants`` when the test does not kill the mutant) and
``waiver`` (the reason a survivor is accepted, on two rows at most of each block's 30).
A row whose line has moved is applied where its old text now stands, if that text is on
exactly one line of the file.

``draw.py`` writes this file and the table, whose last two columns are then filled in by hand.
The table was committed before any mutant was run. A row leaves it only when its mutant does
not build or its line is gone from the RTL. A later draw (``draw.py --add N --class CLASS``)
only adds rows, drawn from the lines not yet in the table.
""")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--commit", default="HEAD")
    parser.add_argument("--add", type=int, default=0, help="rows to add to an existing table")
    parser.add_argument("--class", dest="group", choices=["control", "datapath"])
    parser.add_argument("--drop", default="", help="with --add, the row that leaves the table")
    parser.add_argument("--reason", default="", help="why the dropped row leaves")
    parser.add_argument("--block", choices=["dsa"],
                        help="add the rows of the ML-DSA engine's units to an existing table")
    parser.add_argument("--list", action="store_true", help="print the candidate lines only")
    parser.add_argument("--worktree", action="store_true",
                        help="with --list, read the working tree instead of a commit")
    options = parser.parse_args()
    commit = subprocess.run(["git", "rev-parse", options.commit], cwd=ROOT, capture_output=True,
                            text=True, check=True).stdout.strip()
    if options.list and options.worktree:
        commit = None
    if not RANDOM_SOURCE.exists():
        print(f"missing {RANDOM_SOURCE}")
        return 1

    if options.list:
        for group, units in (("control", CONTROL), ("datapath", DATAPATH),
                             ("control", CONTROL_DSA), ("datapath", DATAPATH_DSA)):
            for e in population(commit, units):
                print(f"{group} {e['file']}:{e['line']} {e['operator']}: {e['old']}  =>  {e['new']}")
        return 0

    if options.block and not options.add:
        if not TABLE.exists():
            print("--block needs an existing table")
            return 1
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle))
        next_id = max(int(r["id"][1:]) for r in rows) + 1
        first = next_id
        sizes = []
        for group, units in (("control", CONTROL_DSA), ("datapath", DATAPATH_DSA)):
            drawn, size = draw(commit, units, PER_CLASS, set())
            sizes.append(size)
            for entry in drawn:
                rows.append(row(f"m{next_id:02d}", group, entry))
                next_id += 1
        text = (f"Rows m{first:02d} to m{next_id - 1:02d} are the ML-DSA signing engine's own "
                f"{2 * PER_CLASS}, drawn at commit {commit[:12]} by ``python3 dv/mutants/draw.py "
                f"--commit {commit[:12]} --block dsa`` in the same way from the logic lines of its "
                f"units ({sizes[0]} control and {sizes[1]} datapath lines), {PER_CLASS} of each.")
        with README.open("a") as handle:
            handle.write("\n" + textwrap.fill(text, width=96, break_long_words=False,
                                               break_on_hyphens=False) + "\n")
    elif options.add:
        if not TABLE.exists() or not options.group:
            print("--add needs an existing table and --class")
            return 1
        with TABLE.open() as handle:
            rows = list(csv.DictReader(handle))
        exclude = {(r["file"], r["old"]) for r in rows}
        exclude |= set(re.findall(r"``([^`]+\.sv)``,\s+``([^`]+)``", README.read_text()))
        next_id = max(int(r["id"][1:]) for r in rows) + 1
        note = ""
        if options.drop:
            dropped = [r for r in rows if r["id"] == options.drop]
            if len(dropped) != 1 or not options.reason:
                print("--drop needs a row of the table and --reason")
                return 1
            rows.remove(dropped[0])
            note = (f"Row {options.drop} (``{dropped[0]['file']}``, ``{dropped[0]['old']}``) "
                    f"left the table because {options.reason}. ")
        if options.block:
            units = CONTROL_DSA if options.group == "control" else DATAPATH_DSA
        else:
            units = CONTROL if options.group == "control" else DATAPATH
        drawn, _ = draw(commit, units, options.add, exclude)
        added = []
        for offset, entry in enumerate(drawn):
            rows.append(row(f"m{next_id + offset:02d}", options.group, entry))
            added.append(rows[-1]["id"])
        text = (f"{note}Row{'s' if len(added) > 1 else ''} {', '.join(added)} "
                f"{'were' if len(added) > 1 else 'was'} added by "
                f"``python3 dv/mutants/draw.py --commit {commit[:12]} --add "
                f"{options.add} --class {options.group}"
                f"{' --block ' + options.block if options.block else ''}``.")
        with README.open("a") as handle:
            handle.write("\n" + textwrap.fill(text, width=96, break_long_words=False,
                                               break_on_hyphens=False) + "\n")
    else:
        if TABLE.exists():
            print(f"{TABLE} exists; later draws only add rows (--add)")
            return 1
        rows = []
        sizes = []
        for group, units in (("control", CONTROL), ("datapath", DATAPATH)):
            drawn, size = draw(commit, units, PER_CLASS, set())
            sizes.append(size)
            for entry in drawn:
                rows.append(row(f"m{len(rows) + 1:02d}", group, entry))
        write_readme(commit, sizes)

    with TABLE.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=COLUMNS, lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"{len(rows)} rows in {TABLE.relative_to(ROOT)}")
    return 0


def row(ident, group, entry):
    return {"id": ident, "unit": entry["unit"], "class": group, "file": entry["file"],
            "line": entry["line"], "old": entry["old"], "new": entry["new"],
            "test": f"unit.{entry['unit']}", "equivalence": "", "waiver": ""}


if __name__ == "__main__":
    sys.exit(main())
