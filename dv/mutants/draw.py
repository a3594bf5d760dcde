#!/usr/bin/env python3
"""Mutant draw."""

import argparse
import random
import re
import subprocess
import sys
import tempfile
from dataclasses import dataclass
from pathlib import Path

UNIT_FOLDERS = ["rtl/phy", "rtl/link", "rtl/track", "rtl/csr", "rtl/ide"]
# The replay buffer is exercised only by the link-layer scenarios that corrupt flits
PREFERRED_TESTS = {"llr": "llctl_crc_on_ack", "fec_tx": "fec_seal_s1", "fec_rx": "fec_single_s1"}
# Files that only the 256-byte flit mode runs, checked by that mode's unit tests
PREFERRED_FILE_TESTS = {
    "rtl/link/jy_pack_beat.sv": "pack256_s1",
    "rtl/link/jy_llctl_rx256.sv": "llctl256_fields",
    "rtl/ide/jy_ide_stream.sv": "ide_stream_s1",
}
COLUMNS = ["id", "unit", "file", "line", "kind", "operator", "old", "new", "test", "status", "note"]
HEADER = [
    "# Mutant table: deliberate test bugs, one changed RTL line each.",
    "# The run script applies a row to a copy of rtl/ and dv/ in the build folder and runs the",
    "# named test on it. The design itself never carries these changes.",
    "# Rows are drawn by dv/mutants/draw.py. A row is removed only when it does not build or its",
    "# line is gone, and later draws only add rows. A waived row gives its reason as the note, and a",
    "# row marked equivalent its proof.",
]

TOKEN_RE = re.compile(
    r"""
    (?P<space>\s+)
  | (?P<string>"(?:[^"\\]|\\.)*")
  | (?P<based>\d*\s*'[sS]?[bBoOdDhH]\s*[0-9a-fA-FxXzZ_?]+)
  | (?P<unbased>'[01xXzZ](?![\w']))
  | (?P<cast>'\()
  | (?P<number>\d[\d_]*(?:\.\d+)?)
  | (?P<name>[A-Za-z_$`][\w$]*)
  | (?P<op><<<|>>>|===|!==|==|!=|<=|>=|&&|\|\||<<|>>|~&|~\||~\^|\^~|->|::|\+:|-:|\+\+|--|\+=|-=|\|=|&=|.)
    """,
    re.VERBOSE,
)

DECLARATION_WORDS = {
    "module", "import", "parameter", "localparam", "typedef", "logic", "wire", "reg", "bit",
    "int", "integer", "genvar", "input", "output", "inout", "function", "task", "struct",
    "enum", "union", "package", "interface", "modport", "byte", "shortint", "longint",
}
ASSERTION_WORDS = {"assert", "assume", "cover", "property", "sequence", "restrict"}
KEYWORDS = DECLARATION_WORDS | ASSERTION_WORDS | {
    "assign", "always", "always_comb", "always_ff", "always_latch", "if", "else", "case",
    "unique", "unique0", "priority", "casez", "casex", "endcase", "begin", "end", "for",
    "foreach", "while", "return", "default", "endfunction", "endtask", "endmodule", "generate",
    "endgenerate", "initial", "final",
}

CONTROL_NAME_RE = re.compile(
    r"valid|ready|(^|_)en(_|$)|enable|fire|state|count|cnt|ptr|full|empty|busy|hold|sel|push|"
    r"pop|(^|_)ok(_|$)|ack|stall|credit|take|timer|timeout|done|lock|grant|pending|(^|_)req(_|$)|"
    r"go(_|$)|start|stop|wait|retry|avail|err|hit|match|last|first|phase|mode|active|idle|drain|"
    r"clear|(^|_)ge(_|$)|flag|prefer|next|wrap|limit|seq|num_|kill|down|up(_|$)|confirm|attempt|"
    r"fill|tick|seen|sent|found|fresh",
    re.IGNORECASE,
)
RESET_RE = re.compile(r"\w*rst_ni?")
OPERAND_END_KINDS = {"name", "number", "based", "unbased"}
COMPARE_OPS = {"==", "!=", "<", ">", "<=", ">=", "===", "!=="}
LOGIC_OPS = {"&&", "||", "!"}


@dataclass
class Token:
    kind: str
    text: str
    start: int
    paren: int
    bracket: int
    part_select: bool


def tokenize(code):
    tokens = []
    for match in TOKEN_RE.finditer(code):
        kind = match.lastgroup
        if kind != "space":
            tokens.append([kind, match.group(), match.start()])
    return tokens


def annotate(raw, paren_start):
    """Give each token its paren and bracket depth and whether it sits in a part-select."""
    tokens = []
    paren = paren_start
    brackets = []
    for index, (kind, text, start) in enumerate(raw):
        if text == "[":
            close = find_close(raw, index, "[", "]")
            inner = {t[1] for t in raw[index + 1:close]} if close else set()
            brackets.append(bool(inner & {":", "+:", "-:"}) or close is None)
        part_select = any(brackets)
        tokens.append(Token(kind, text, start, paren, len(brackets), part_select))
        if text == "(" or text == "'(":
            paren += 1
        elif text == ")":
            paren -= 1
        elif text == "]" and brackets:
            brackets.pop()
    return tokens, paren


def find_close(raw, index, opening, closing):
    depth = 0
    for position in range(index, len(raw)):
        if raw[position][1] == opening:
            depth += 1
        elif raw[position][1] == closing:
            depth -= 1
            if depth == 0:
                return position
    return None


def strip_comments(text, in_block):
    """Blank out comments, keeping positions, and report whether a block comment is open."""
    out = []
    index = 0
    while index < len(text):
        if in_block:
            end = text.find("*/", index)
            if end < 0:
                out.append(" " * (len(text) - index))
                return "".join(out), True
            out.append(" " * (end + 2 - index))
            index = end + 2
            in_block = False
        elif text.startswith("//", index):
            out.append(" " * (len(text) - index))
            break
        elif text.startswith("/*", index):
            in_block = True
        elif text[index] == '"':
            end = index + 1
            while end < len(text) and text[end] != '"':
                end += 2 if text[end] == "\\" else 1
            out.append(text[index:end + 1])
            index = end + 1
        else:
            out.append(text[index])
            index += 1
    return "".join(out), in_block


def operand_end(token):
    return token is not None and (token.kind in OPERAND_END_KINDS or token.text in {")", "]", "}"})


def find_sites(code, tokens, has_assignment):
    """List (operator, start, end, replacement) for every change the operator list allows."""
    sites = []
    for index, token in enumerate(tokens):
        before = tokens[index - 1] if index else None
        after = tokens[index + 1] if index + 1 < len(tokens) else None
        text = token.text
        binary = operand_end(before)
        end = token.start + len(text)

        def add(name, replacement, start=token.start, stop=end):
            sites.append((name, start, stop, replacement))

        if token.kind == "op":
            if text == "==":
                add("eq-to-ne", "!=")
            elif text == "!=":
                add("ne-to-eq", "==")
            elif text == "<" and binary:
                add("lt-to-le", "<=")
            elif text == ">" and binary:
                add("gt-to-ge", ">=")
            elif text == "<=" and (token.paren > 0 or has_assignment(index)):
                add("le-to-lt", "<")
            elif text == ">=":
                add("ge-to-gt", ">")
            elif text == "&&":
                add("and-to-or", "||")
            elif text == "||":
                add("or-to-and", "&&")
            elif text == "&":
                add("bitand-to-bitor" if binary else "redand-to-redor", "|")
            elif text == "|":
                add("bitor-to-bitand" if binary else "redor-to-redand", "&")
            elif text == "^" and binary:
                add("xor-to-or", "|")
            elif text == "+" and binary and not token.part_select:
                add("add-to-sub", "-")
            elif text == "-" and binary and not token.part_select:
                add("sub-to-add", "+")
            elif text == "<<":
                add("shl-to-shr", ">>")
            elif text == ">>":
                add("shr-to-shl", "<<")
            elif text == "!" and not binary:
                add("not-removed", "")
            elif text == "~" and not binary:
                add("inv-removed", "")
            elif text in {"~&", "~|"} and not binary:
                add("inv-removed", text[1])
            elif text == "[" and after is not None and after.kind == "number" and not token.part_select:
                closing = tokens[index + 2] if index + 2 < len(tokens) else None
                if closing is not None and closing.text == "]":
                    value = int(after.text.replace("_", ""))
                    changed = value - 1 if value > 0 else value + 1
                    sites.append(("bit-select-by-one", after.start, after.start + len(after.text),
                                  str(changed)))
        elif token.kind == "based" and not (after is not None and after.kind == "cast"):
            replacement = constant_by_one(text)
            if replacement is not None:
                add("constant-by-one", replacement)
        elif token.kind == "unbased":
            if text in {"'0", "'1"}:
                add("constant-by-one", "'1" if text == "'0" else "'0")
        elif token.kind == "name" and text == "if" and after is not None and after.text == "(":
            close = None
            depth = 0
            for position in range(index + 1, len(tokens)):
                if tokens[position].text in {"(", "'("}:
                    depth += 1
                elif tokens[position].text == ")":
                    depth -= 1
                    if depth == 0:
                        close = tokens[position]
                        break
            if close is not None:
                inner = code[after.start + 1:close.start]
                sites.append(("condition-negated", after.start, close.start + 1,
                              f"(!({inner}))"))
    return sites


def constant_by_one(text):
    match = re.fullmatch(r"(\d*)\s*'([sS]?)([bBoOdDhH])\s*([0-9a-fA-F_]+)", text)
    if match is None:
        return None
    width_text, signed, base_letter, digits = match.groups()
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[base_letter.lower()]
    value = int(digits.replace("_", ""), base)
    width = int(width_text) if width_text else 32
    changed = value + 1 if value + 1 < (1 << width) else value - 1
    if changed < 0:
        return None
    digits_out = {2: "b", 8: "o", 10: "d", 16: "x"}[base]
    body = format(changed, digits_out)
    if base == 16 and digits.isupper():
        body = body.upper()
    return f"{width_text}'{signed}{base_letter}{body}"


def statement_target(tokens):
    """Name assigned by the statement, the part before = or <= at depth zero."""
    for index, token in enumerate(tokens):
        if token.paren == 0 and token.bracket == 0 and token.text in {"=", "<=", "+=", "-=", "|=", "&="}:
            names = [t.text for t in tokens[:index] if t.kind == "name" and t.text not in KEYWORDS]
            return names[0] if names else None
    return None


def scan_file(path):
    """Yield (line number, text, kind, sites) for every candidate line."""
    lines = path.read_text().splitlines()
    in_block = False
    skip_until = None
    skip_depth = 0
    paren = 0
    target = None
    open_statement = False
    reset_depth = 0
    for number, text in enumerate(lines, start=1):
        code, in_block = strip_comments(text, in_block)
        raw = tokenize(code)
        if not raw:
            continue

        # Leave out reset branches, whose values are set by the reset rule
        words = [token[1] for token in raw]
        resets = any(RESET_RE.fullmatch(word) for word in words)
        if reset_depth == 0 and resets and "if" in words and "begin" in words:
            reset_depth = words.count("begin") - words.count("end")
            continue
        if reset_depth > 0:
            for word in words:
                if word == "begin":
                    reset_depth += 1
                elif word == "end":
                    reset_depth -= 1
                    if reset_depth == 0:
                        break
            continue

        # Follow a construct that is never mutated to its end
        if skip_until is not None:
            skip_depth, done = track_skip(raw, skip_until, skip_depth)
            if done:
                skip_until = None
            continue
        first = raw[0][1]
        second = raw[1][1] if len(raw) > 1 else ""
        third = raw[2][1] if len(raw) > 2 else ""
        starts_statement = not open_statement and paren == 0
        skip = "macro" if first.startswith("`") else None
        if starts_statement and skip is None:
            if first == "module":
                skip = "header"
            elif first in DECLARATION_WORDS or first in {"automatic", "static", "const", "var"}:
                skip = ";"
            elif first in ASSERTION_WORDS or second in ASSERTION_WORDS or third in ASSERTION_WORDS:
                skip = ";"
            elif (raw[0][0] == "name" and first not in KEYWORDS
                  and (second == "#" or (raw[1][0] == "name" and second not in KEYWORDS
                                         and third in {"(", ";", ",", "["}))):
                skip = ";"
        if skip is not None:
            skip_depth, done = track_skip(raw, skip, 0)
            if not done:
                skip_until = skip
            continue

        # Carry the assigned name over the lines of one statement
        tokens, paren_after = annotate(raw, paren)
        if starts_statement or target is None:
            target = statement_target(tokens)
        statement = target
        paren = max(paren_after, 0)
        assigns = any(t.paren == 0 and t.bracket == 0 and t.text in {"=", "<="} for t in tokens)
        if first == "assign" or assigns:
            open_statement = raw[-1][1] != ";"
        elif open_statement and raw[-1][1] == ";":
            open_statement = False
        open_statement = open_statement or paren > 0
        if not open_statement:
            target = None

        # Leave out loop headers, clock events and generate blocks
        if resets or set(words) & {"for", "foreach", "while", "posedge", "negedge", "genvar"}:
            continue
        if re.search(r"begin\s*:\s*\w+", code):
            continue

        def has_assignment(index, tokens=tokens):
            return any(t.paren == 0 and t.text in {"=", "<="} for t in tokens[:index])

        # Leave out whole-signal defaults such as "x = '0;", whose faults are mostly equivalent
        if re.fullmatch(r"\s*\w+\s*=\s*(\d*'[sS]?[bdhoBDHO]?[0-9a-fA-F_]+|\w+'\(0\))\s*;\s*", code):
            continue

        sites = find_sites(code, tokens, has_assignment)
        if not sites or "\t" in text:
            continue
        yield number, text, classify(tokens, statement), sites


def track_skip(raw, until, depth):
    """Count brackets through a skipped construct and report whether it ends on this line."""
    previous = ""
    for _, text, _ in raw:
        if text in {"(", "[", "{", "'("}:
            depth += 1
        elif text in {")", "]", "}"}:
            depth -= 1
        elif text == ";" and depth <= 0 and (until == ";" or previous == ")"):
            return 0, True
        previous = text
    if until == "macro" and depth <= 0:
        return 0, True
    return depth, False


def classify(tokens, target):
    words = [t.text for t in tokens]
    if words[0] in {"if", "case", "unique", "priority", "else", "end"} and "(" in words:
        return "control"
    for index, token in enumerate(tokens):
        if token.text in LOGIC_OPS or token.text in COMPARE_OPS - {"<="}:
            return "control"
        if token.text == "<=" and (token.paren > 0 or any(
                t.paren == 0 and t.text in {"=", "<="} for t in tokens[:index])):
            return "control"
    if target and CONTROL_NAME_RE.search(target):
        return "control"
    return "datapath"


def module_units(root):
    """Map every unit file to its unit: the top module of its instance tree in the unit folders."""
    files = []
    for folder in UNIT_FOLDERS:
        files += sorted(p for p in (root / folder).glob("*.sv") if not p.stem.endswith("_pkg"))
    modules = {}
    for path in files:
        match = re.search(r"^\s*module\s+(\w+)", path.read_text(), re.MULTILINE)
        if match:
            modules[match.group(1)] = path
    parent = {}
    for name, path in modules.items():
        text = path.read_text()
        for child in modules:
            if child != name and re.search(rf"^\s*{child}\s*(#|\w+\s*\()", text, re.MULTILINE):
                parent[child] = name
    units = {}
    for name, path in modules.items():
        top = name
        while top in parent:
            top = parent[top]
        units[path] = re.sub(r"^jy_", "", top)
    return units


def unit_tests(root, units):
    """Pick for each unit the first listed test of the testbench that instantiates it."""
    tests = []
    for text in (root / "dv/tests/tests.txt").read_text().splitlines():
        words = text.split("#", 1)[0].split()
        if len(words) >= 4:
            tests.append((words[0], words[1]))
    chosen = {}
    listed = {name for name, _ in tests}
    for unit in sorted(set(units.values())):
        if PREFERRED_TESTS.get(unit) in listed:
            chosen[unit] = PREFERRED_TESTS[unit]
            continue
        pattern = re.compile(rf"^\s*jy_{unit}\s*(#|\w+\s*\()", re.MULTILINE)
        for name, filelist in tests:
            folder = (root / filelist).parent
            if not filelist.startswith("dv/unit/"):
                continue
            if any(pattern.search(p.read_text()) for p in folder.glob("*.sv")):
                chosen[unit] = name
                break
        if unit not in chosen:
            top_level = [name for name, filelist in tests if filelist.startswith("dv/tb/")]
            chosen[unit] = top_level[0] if top_level else ""
    return chosen


def shuffle(lines, seed):
    with tempfile.NamedTemporaryFile("w", suffix=".txt", delete=False) as handle:
        handle.write("".join(line + "\n" for line in lines))
        name = handle.name
    command = f"shuf --random-source=<(yes {seed}) {name}"
    result = subprocess.run(["bash", "-c", command], capture_output=True, text=True, check=False)
    Path(name).unlink()
    if result.returncode != 0:
        sys.exit(f"draw: shuf failed: {result.stderr.strip()}")
    return result.stdout.splitlines()


def spread(shuffled, count):
    """Take lines unit by unit in the shuffled order, so every unit gets its turn."""
    queues = {}
    for entry in shuffled:
        queues.setdefault(entry.split("\t")[0], []).append(entry)
    taken = []
    while len(taken) < count and any(queues.values()):
        for unit in list(queues):
            if queues[unit] and len(taken) < count:
                taken.append(queues[unit].pop(0))
    return taken


def read_table(path):
    header = []
    rows = []
    if not path.exists():
        return header, rows
    for text in path.read_text().splitlines():
        if text.startswith("#"):
            header.append(text)
        elif text.strip():
            fields = text.split("\t")
            if fields[0] == "id":
                continue
            if len(fields) != len(COLUMNS):
                sys.exit(f"draw: {path} has a row of {len(fields)} fields: {text[:60]}")
            rows.append(dict(zip(COLUMNS, fields)))
    return header, rows


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines from the unit RTL")
    parser.add_argument("--seed", required=True, type=int, help="shuf seed, recorded in the table")
    parser.add_argument("--table", type=Path, required=True)
    parser.add_argument("--root", type=Path, default=Path(__file__).resolve().parents[2])
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--datapath", type=int, default=15)
    parser.add_argument("--list", action="store_true", help="print the candidates and stop")
    parser.add_argument("--files", nargs="+", help="draw only from these unit files (paths from the root)")
    args = parser.parse_args()
    root = args.root.resolve()

    # Read what is drawn already
    header, rows = read_table(args.table)
    if any(re.search(rf"--seed {args.seed}\b", line) for line in header):
        sys.exit(f"draw: seed {args.seed} was drawn already, pick another")
    drawn = {(row["file"], row["old"]) for row in rows}

    # List candidate lines
    units = module_units(root)
    tests = unit_tests(root, units)
    for unit, name in sorted(tests.items()):
        print(f"draw: unit {unit} is checked by {name or 'no test'}")
    candidates = {"control": [], "datapath": []}
    sites_of = {}
    for path, unit in units.items():
        relative = path.relative_to(root).as_posix()
        if args.files and relative not in args.files:
            continue
        found = 0
        for number, text, kind, sites in scan_file(path):
            if (relative, text) in drawn:
                continue
            key = f"{unit}\t{relative}\t{number}"
            candidates[kind].append(key)
            sites_of[key] = (text, sites)
            found += 1
            if args.list:
                operators = sorted({site[0] for site in sites})
                print(f"  {kind:8} {relative}:{number}: {text.strip()}  [{' '.join(operators)}]")
        print(f"draw: {relative} ({unit}): {found} candidate lines")
    print(f"draw: {len(candidates['control'])} control and "
          f"{len(candidates['datapath'])} datapath candidates")
    if args.list:
        return 0

    # Shuffle each kind and take the lines
    picked = []
    for kind, count in (("control", args.control), ("datapath", args.datapath)):
        taken = spread(shuffle(sorted(candidates[kind]), args.seed), count)
        if len(taken) < count:
            sys.exit(f"draw: only {len(taken)} {kind} lines for {count} mutants")
        picked += [(kind, key) for key in taken]

    # Pick each line's change, a constant only where no operator applies
    next_id = 1 + max((int(row["id"][1:]) for row in rows), default=0)
    new_rows = []
    for kind, key in picked:
        unit, relative, number = key.split("\t")
        text, sites = sites_of[key]
        chooser = random.Random(f"{args.seed}:{relative}:{number}")
        operators = sorted({site[0] for site in sites} - {"constant-by-one"}) or ["constant-by-one"]
        operator = chooser.choice(operators)
        _, start, stop, replacement = chooser.choice([site for site in sites if site[0] == operator])
        new_text = text[:start] + replacement + text[stop:]
        new_rows.append({
            "id": f"M{next_id:03d}", "unit": unit, "file": relative, "line": number,
            "kind": kind, "operator": operator, "old": text, "new": new_text,
            "test": PREFERRED_FILE_TESTS.get(relative, tests.get(unit, "")),
            "status": "not run", "note": "",
        })
        print(f"draw: M{next_id:03d} {relative}:{number} {kind} {operator}")
        next_id += 1

    # Write the table, keeping every earlier row
    if not header:
        header = list(HEADER)
    files = f" --files {' '.join(args.files)}" if args.files else ""
    header.append(f"# Drawn with: draw.py --seed {args.seed} --control {args.control} "
                  f"--datapath {args.datapath}{files}, rows {new_rows[0]['id']} to {new_rows[-1]['id']}")
    with open(args.table, "w") as table:
        table.write("\n".join(header) + "\n")
        table.write("\t".join(COLUMNS) + "\n")
        for row in rows + new_rows:
            table.write("\t".join(str(row[column]) for column in COLUMNS) + "\n")
    print(f"draw: {len(new_rows)} rows added to {args.table}, {len(rows) + len(new_rows)} in all")
    return 0


if __name__ == "__main__":
    sys.exit(main())
