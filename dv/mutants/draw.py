#!/usr/bin/env python3
# =============================================================================
# draw.py : draw one-line RTL mutants into the mutant table
# =============================================================================
"""Draw the mutant table from the unit RTL.

Candidate lines are statements of the unit RTL (not packages, interfaces,
checkers, binds, generated tables or functions that only set parameters) that
hold a site for one of these faults:

    eq_ne       == <-> !=
    lt_le       <  <-> <=
    gt_ge       >  <-> >=
    add_sub     +  <-> -
    and_or      &  <-> |
    land_lor    && <-> ||
    drop_not    ~ or ! removed
    const_step  a constant plus or minus one
    bit_flip    1'b0 <-> 1'b1
    negate_if   if (c) -> if (!(c))

Each line is classed as control (conditions, state, counters, handshakes,
pointers) or datapath. In the first full draw every unit of the time got five
rows, three of one class and two of the other, so that the table held 15 of
each. Later units and later rows come from draws with --append. The lines are drawn with
shuf from a byte stream made from the seed, and each drawn line gets one of
its sites by a generator seeded with the seed and the line.
"""

import argparse
import hashlib
import random
import re
import subprocess
import sys
import tempfile
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent.parent
UNITS = ("common", "fe", "job", "ldpc", "out", "rr", "tp")
# Shares of the first full draw, which predates the tp unit
SHARE = {"control": (3, 2, 3, 2, 3, 2), "datapath": (2, 3, 2, 3, 2, 3)}
FULL_DRAW_UNITS = UNITS[:len(SHARE["control"])]
# Units whose rows run only against these test folders, fastest first
UNIT_TESTS = {"tp": ("tp_butterfly", "tp_engine", "tp_deprecode")}
COLUMNS = ("id", "file", "line", "old", "new", "unit", "class", "test")
HEADER = (
    "# Deliberate test bugs. Each row is planted in a copy of rtl/ under build/mutants/,\n"
    "# never in the product. Rows are only added by later draws; a row is removed only\n"
    "# if it does not build or its line is gone.\n"
)

DECLARATIONS = {
    "logic", "wire", "reg", "bit", "byte", "int", "integer", "input", "output", "inout",
    "parameter", "localparam", "typedef", "genvar", "import", "module", "interface",
    "package", "function", "task", "struct", "enum", "const", "var", "signed", "unsigned",
}
BLOCK_WORDS = {"begin", "end", "endcase", "endmodule", "endfunction", "endgenerate", "endtask",
               "generate", "else", "fork", "join"}
STARTERS = {"assign", "if", "case", "casez", "unique", "unique0", "priority", "for", "return",
            "always", "always_ff", "always_comb", "always_latch", "default"}

CONTROL_WORDS = {
    "state", "fsm", "next", "count", "counter", "cnt", "ptr", "pointer", "valid", "ready",
    "req", "request", "ack", "grant", "busy", "done", "start", "last", "first", "full", "empty",
    "enable", "en", "sel", "select", "push", "pop", "stall", "flush", "idle", "pending",
    "credit", "credits", "tag", "slot", "lap", "phase", "step", "steps", "iter", "index", "idx",
    "addr", "beat", "beats", "occupied", "abort", "error", "err", "irq", "flag", "flags", "wait",
    "hold", "held", "lock", "locked", "load", "ce", "we", "re", "owner", "turn", "token",
    "tokens", "head", "tail", "left", "remaining", "active", "fire", "accept", "retire", "alloc",
    "free", "bypass", "wrap", "cycle", "cycles", "burst", "len", "outstanding", "queued", "use",
    "go", "kill", "stop", "halt", "halted", "skip", "resume", "reading", "writing", "mode", "ok",
    "fail", "failed", "open", "issue", "issued", "advance", "clear", "enter", "release",
    "released", "lost", "live", "inc", "dec", "run", "flight", "final", "take", "sent",
    "retired", "loaded", "seen", "written", "bank", "commit", "write", "read", "hit", "miss",
    "aw", "ar", "wr", "rd", "out", "in", "wb", "back", "match", "mismatch", "end", "bad",
    "complete", "armed",
}

# Names that hold one of these anywhere are control, such as grant_desc
HANDSHAKE_WORDS = {
    "valid", "ready", "grant", "req", "ack", "state", "count", "counter", "cnt", "ptr",
    "pointer", "fire", "busy", "done", "enable", "sel", "push", "pop", "stall", "flush",
    "pending", "credit", "credits", "tag", "slot", "lap", "phase", "beat", "addr", "index",
    "idx", "abort", "error", "err", "irq", "flag", "flags", "next", "fsm", "full", "empty",
    "wrap", "outstanding", "token", "tokens",
}


# -----------------------------------------------------------------------------
# Source text
# -----------------------------------------------------------------------------

def blank_comments(text):
    """Replace comments and strings by spaces, keeping every offset and newline."""
    out = list(text)
    i = 0
    n = len(text)
    while i < n:
        if text.startswith("//", i):
            j = text.find("\n", i)
            j = n if j < 0 else j
            out[i:j] = " " * (j - i)
            i = j
        elif text.startswith("/*", i):
            j = text.find("*/", i + 2)
            j = n if j < 0 else j + 2
            out[i:j] = [c if c == "\n" else " " for c in text[i:j]]
            i = j
        elif text[i] == '"':
            j = i + 1
            while j < n and text[j] != '"':
                j += 2 if text[j] == "\\" else 1
            j = min(j + 1, n)
            out[i:j] = " " * (j - i)
            i = j
        else:
            i += 1
    return "".join(out)


def statements(code):
    """Split blanked code into (start, end) spans at ';' and block keywords."""
    spans = []
    depth = 0
    start = 0
    splits = set()
    for match in re.finditer(r"\bcase[xz]?\s*\(", code):
        splits.add(matching_paren(code, match.end() - 1) + 1)
    for match in re.finditer(r"[()\[\]{};]|\b[a-z_]\w*\b", code):
        token = match.group(0)
        if token in "([{":
            depth += 1
        elif token in ")]}":
            depth -= 1
        elif depth == 0 and token == ";":
            spans.append((start, match.end()))
            start = match.end()
        elif depth == 0 and token in BLOCK_WORDS:
            spans.append((start, match.start()))
            start = match.end()
        elif depth == 0 and token in STARTERS and code[start:match.start()].strip():
            if not re.search(r"\b(unique|unique0|priority)\s*$", code[start:match.start()]):
                spans.append((start, match.start()))
                start = match.start()
    spans.append((start, len(code)))
    split_spans = []
    for a, b in spans:
        for cut in sorted(c for c in splits if a < c < b):
            split_spans.append((a, cut))
            a = cut
        split_spans.append((a, b))
    return [(a, b) for a, b in split_spans if code[a:b].strip()]


def first_words(text):
    return re.findall(r"[A-Za-z_][\w$]*", text.strip())[:3]


def statement_kind(text):
    """logic, condition or None (declarations, headers, loops, instances)."""
    body = re.sub(r"^\s*:\s*\w+", "", text).strip()
    body = re.sub(r"^(\w+)\s*:(?!:)\s*", "", body) if not body.startswith("default") else \
        re.sub(r"^default\s*:\s*", "", body)
    words = first_words(body)
    if not words:
        return None
    head = words[0]
    if head in DECLARATIONS or head.startswith("$") or head in {"for", "always", "always_ff",
                                                                 "always_comb", "always_latch"}:
        return None
    if head in {"if", "case", "casez", "unique", "unique0", "priority"}:
        return "condition"
    if head in {"assign", "return"}:
        return "logic"
    if re.match(r"^[\w.\[\]{}:,'\s+\-*()]*?(<=|(?<![=!<>])=(?!=))", body):
        return "logic"
    return None


def is_control(text):
    """An assignment to a handshake, counter, pointer or state name, or a counter step."""
    body = re.sub(r"^\s*(assign\s+)?", "", text)
    match = re.match(r"^([^=<]*?)(<=|(?<![=!<>])=(?!=))(.*)$", body, re.S)
    if not match:
        return False
    name = match.group(1)
    while re.search(r"\[[^\[\]]*\]", name):
        name = re.sub(r"\[[^\[\]]*\]", " ", name)
    name = name.strip()
    if name and re.search(rf"^\s*{re.escape(name)}\s*[+-]", match.group(3)):
        return True
    names = [part.split(".")[-1].lower() for part in re.split(r"[\s{},]+", name) if part]
    for part in names:
        words = part.split("_")
        if set(words) & HANDSHAKE_WORDS:
            return True
        noun = words[-1]
        if noun in CONTROL_WORDS or any(len(word) >= 4 and noun.endswith(word)
                                        for word in CONTROL_WORDS):
            return True
    return False


def elaboration_functions(code):
    """Functions that are called only in parameter declarations or in each other."""
    bodies = {}
    for match in re.finditer(r"\bfunction\s+(?:automatic\s+)?[^;(]*?\b(\w+)\s*\(", code):
        bodies[match.group(1)] = (match.start(), code.find("endfunction", match.end()))
    constant = set()
    changed = True
    while changed:
        changed = False
        for name in bodies:
            if name in constant:
                continue
            uses = []
            for call in re.finditer(rf"\b{name}\s*\(", code):
                caller = next((other for other, (a, b) in bodies.items() if a <= call.start() < b), None)
                line = code[code.rfind("\n", 0, call.start()) + 1: code.find("\n", call.start())]
                if caller == name:
                    continue
                uses.append(caller if caller else line)
            if uses and all(use in constant or (use not in bodies and re.search(
                    r"\b(localparam|parameter)\b", use)) for use in uses):
                constant.add(name)
                changed = True
    return {name: bodies[name] for name in constant}


# -----------------------------------------------------------------------------
# Fault sites
# -----------------------------------------------------------------------------

def bracket_ranges(code, start, end):
    """Spans of [...] inside a statement that hold a ':' (part-selects)."""
    ranges = []
    stack = []
    for i in range(start, end):
        if code[i] == "[":
            stack.append(i)
        elif code[i] == "]" and stack:
            open_at = stack.pop()
            if ":" in code[open_at:i]:
                ranges.append((open_at, i))
    return ranges


def assignment_offset(code, start, end):
    """Offset of the statement's own '<=' or '=' at depth 0, or -1."""
    depth = 0
    i = start
    while i < end:
        c = code[i]
        if c in "([{":
            depth += 1
        elif c in ")]}":
            depth -= 1
        elif depth == 0 and code.startswith("<=", i):
            return i
        elif depth == 0 and c == "=" and code[i - 1] not in "=!<>" and code[i + 1:i + 2] != "=":
            return i
        i += 1
    return -1


def sites(code, start, end):
    """Every (offset, length, replacement, operator) inside a statement."""
    found = []
    excluded = bracket_ranges(code, start, end)
    assign_at = assignment_offset(code, start, end)
    text = code[start:end]

    def add(pos, length, new, operator):
        absolute = start + pos
        if any(a < absolute < b for a, b in excluded):
            return
        found.append((absolute, length, new, operator))

    for m in re.finditer(r"(?<![=!<>])==(?!=)|(?<![=!])!=(?!=)", text):
        add(m.start(), 2, "!=" if m.group(0) == "==" else "==", "eq_ne")
    for m in re.finditer(r"(?<![<=])<=(?!=)|(?<![<=])<(?![<=\-])", text):
        if start + m.start() == assign_at:
            continue
        add(m.start(), len(m.group(0)), "<" if m.group(0) == "<=" else "<=", "lt_le")
    for m in re.finditer(r"(?<![>=\-|])>=|(?<![>=\-|])>(?![>=])", text):
        add(m.start(), len(m.group(0)), ">" if m.group(0) == ">=" else ">=", "gt_ge")
    for m in re.finditer(r"(?<![+\-])[+\-](?![+\-=:>])", text):
        before = text[:m.start()].rstrip()
        if before.endswith("'") or re.search(r"\d[eE]$", before):
            continue
        add(m.start(), 1, "-" if m.group(0) == "+" else "+", "add_sub")
    for m in re.finditer(r"(?<![&|~])[&|](?![&|=\->])", text):
        add(m.start(), 1, "|" if m.group(0) == "&" else "&", "and_or")
    for m in re.finditer(r"&&|\|\|", text):
        add(m.start(), 2, "||" if m.group(0) == "&&" else "&&", "land_lor")
    for m in re.finditer(r"!(?!=)|(?<![\^])~(?![\^])", text):
        add(m.start(), 1, "", "drop_not")
    for m in re.finditer(r"(?<![\w'])1'b([01])\b", text):
        add(m.start(), 4, "1'b1" if m.group(1) == "0" else "1'b0", "bit_flip")
    for m in re.finditer(r"(?<![\w'$.])(\d+)?'([sS]?)([dDhHbB])([0-9a-fA-F_]+)\b|(?<![\w'$.])(\d+)\b(?!\s*')", text):
        add_constant(m, add)
    for m in re.finditer(r"\bif\s*\(", text):
        close = matching_paren(text, m.end() - 1)
        if close > 0:
            condition = text[m.end():close]
            add(m.start(), close + 1 - m.start(), f"if (!({condition.strip()}))", "negate_if")
    return found


def add_constant(match, add):
    if match.group(5) is not None:
        value = int(match.group(5))
        text = match.group(5)
        if re.match(r"\s*\{", match.string[match.end():]):
            return
        add(match.start(), len(text), ("+1", str(value + 1), str(value - 1) if value else None),
            "const_step")
        return
    size, signed, base, digits = match.group(1), match.group(2), match.group(3), match.group(4)
    if size == "1" and base in "bB":
        return
    radix = {"d": 10, "h": 16, "b": 2}[base.lower()]
    try:
        value = int(digits.replace("_", ""), radix)
    except ValueError:
        return
    limit = (1 << int(size)) if size else None

    def spell(v):
        if v < 0 or (limit is not None and v >= limit):
            return None
        body = {10: str(v), 16: format(v, "x"), 2: format(v, "b")}[radix]
        return f"{size or ''}'{signed}{base}{body}"

    add(match.start(), len(match.group(0)), ("+1", spell(value + 1), spell(value - 1)), "const_step")


def matching_paren(text, open_at):
    depth = 0
    for i in range(open_at, len(text)):
        if text[i] == "(":
            depth += 1
        elif text[i] == ")":
            depth -= 1
            if depth == 0:
                return i
    return -1


# -----------------------------------------------------------------------------
# Candidates
# -----------------------------------------------------------------------------

def shipped_files(root):
    files = []
    for unit in UNITS:
        for path in sorted((root / "rtl" / unit).glob("*.sv")):
            name = path.stem
            head = path.read_text()[:600]
            if (name.endswith(("_pkg", "_if", "_sva", "_bind"))
                    or re.search(r"^\s*(interface|package|checker)\b", path.read_text(), re.M)
                    or "Generated by" in head or ", generated" in head):
                continue
            files.append((unit, path))
    return files


def candidates(root):
    """{(file, line): {"unit", "class", "text", "sites"}} for every candidate line."""
    found = {}
    for unit, path in shipped_files(root):
        source = path.read_text()
        lines = source.splitlines()
        code = blank_comments(source)
        line_starts = [0]
        for line in lines:
            line_starts.append(line_starts[-1] + len(line) + 1)
        skip_spans = list(elaboration_functions(code).values())
        module_spans = [(m.end(), m.end() + code[m.end():].find(");"))
                        for m in re.finditer(r"\bmodule\b", code)]
        relative = str(path.relative_to(root))
        for start, end in statements(code):
            if any(a <= start < b for a, b in skip_spans + module_spans):
                continue
            kind = statement_kind(code[start:end])
            if kind is None:
                continue
            for offset, length, new, operator in sites(code, start, end):
                number = next(i for i in range(len(lines)) if line_starts[i + 1] > offset)
                column = offset - line_starts[number]
                line = lines[number]
                if "\n" in code[offset:offset + length]:
                    continue
                if kind == "condition" or operator == "negate_if":
                    klass = "control"
                else:
                    klass = "control" if is_control(code[start:end]) else "datapath"
                entry = found.setdefault((relative, number + 1), {
                    "unit": unit, "class": klass, "text": line, "sites": []})
                if klass == "control":
                    entry["class"] = "control"
                entry["sites"].append((column, length, new, operator))
    return found


def mutate(text, site, rng):
    column, length, new, operator = site
    if operator == "const_step":
        choices = [v for v in new[1:] if v is not None]
        if not choices:
            return None
        new = rng.choice(choices)
    mutated = text[:column] + new + text[column + length:]
    return mutated if mutated.strip() != text.strip() else None


# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

def module_tree(root):
    """(defined modules, instantiations by module)."""
    definitions = {}
    sources = list((root / "rtl").glob("*/*.sv")) + list((root / "rtl").glob("*.sv"))
    sources += list((ROOT / "dv" / "tests").glob("*/*.sv"))
    texts = {}
    for path in sources:
        code = blank_comments(path.read_text())
        texts[path] = code
        for name in re.findall(r"^\s*module\s+(\w+)", code, re.M):
            definitions[name] = path
    children = defaultdict(set)
    for path, code in texts.items():
        for module in re.finditer(r"^\s*module\s+(\w+)(.*?)\bendmodule\b", code, re.M | re.S):
            for name in definitions:
                if re.search(rf"\b{name}\s*(#|[A-Za-z_]\w*\s*\()", module.group(2)):
                    children[module.group(1)].add(name)
    return definitions, children


def test_of_module(root):
    """The smallest unit test whose testbench reaches each module.

    A test folder is rooted at the TOP of its test.cfg, or at the testbench
    modules in the folder while it has none. Top-level tests are not unit tests
    and are passed over.
    """
    definitions, children = module_tree(root)
    reach = {}
    for folder in sorted(p for p in (ROOT / "dv" / "tests").iterdir() if p.is_dir()):
        config = folder / "test.cfg"
        match = re.search(r"^\s*TOP\s*=\s*(\w+)", config.read_text(), re.M) if config.is_file() else None
        if match:
            roots = [match.group(1)]
        else:
            roots = [name for name, path in definitions.items() if path.parent == folder]
        if not roots or "alm_top" in roots:
            continue
        seen = set()
        stack = list(roots)
        while stack:
            module = stack.pop()
            if module not in seen:
                seen.add(module)
                stack.extend(children.get(module, ()))
        reach[folder.name] = seen
    best = {}
    for test in sorted(reach, key=lambda t: (len(reach[t]), t)):
        for module in reach[test]:
            best.setdefault(module, test)
    return definitions, best, reach


def test_for(path, unit, definitions, best, reach):
    modules = [name for name, file in definitions.items() if file.resolve() == path.resolve()]
    if unit in UNIT_TESTS:
        for test in UNIT_TESTS[unit]:
            if any(module in reach.get(test, ()) for module in modules):
                return test
        return UNIT_TESTS[unit][-1]
    for module in modules:
        if module in best:
            return best[module]
    return unit


# -----------------------------------------------------------------------------
# Draw
# -----------------------------------------------------------------------------

def shuf(items, count, seed, stratum, folder):
    source = folder / f"{stratum}.bin"
    source.write_bytes(hashlib.shake_256(f"{seed}/{stratum}".encode()).digest(1 << 16))
    result = subprocess.run(
        ["shuf", "-n", str(count), f"--random-source={source}"],
        input="".join(f"{item}\n" for item in items), capture_output=True, text=True, check=True)
    return result.stdout.split()


def read_table(path):
    rows = []
    for line in path.read_text().splitlines():
        if line.startswith("#") or not line.strip():
            continue
        fields = line.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields)))
    return rows


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", required=True, help="seed of the random byte stream")
    parser.add_argument("--out", type=Path, required=True, help="table to write")
    parser.add_argument("--root", type=Path, default=ROOT, help="tree whose rtl/ is drawn from")
    parser.add_argument("--append", metavar="UNIT:CLASS:COUNT", action="append", default=[],
                        help="add rows to an existing table instead of a full draw")
    parser.add_argument("--files", nargs="+", metavar="FILE",
                        help="draw only from these RTL files (paths under the root)")
    parser.add_argument("--match", metavar="REGEX",
                        help="draw only lines whose text matches this expression")
    parser.add_argument("--list", action="store_true", help="print the candidate counts and exit")
    args = parser.parse_args()
    root = args.root.resolve()

    pool = candidates(root)
    if args.files:
        pool = {key: entry for key, entry in pool.items() if key[0] in args.files}
        if not pool:
            print(f"error: no candidate line in {' '.join(args.files)}")
            return 1
    if args.match:
        pool = {key: entry for key, entry in pool.items() if re.search(args.match, entry["text"])}
        if not pool:
            print(f"error: no candidate line matches {args.match}")
            return 1
    strata = defaultdict(list)
    for (file, line), entry in sorted(pool.items()):
        strata[(entry["unit"], entry["class"])].append(f"{file}:{line}")
    if args.list:
        for unit in UNITS:
            print(f"{unit:8s} control {len(strata[(unit, 'control')]):4d}  "
                  f"datapath {len(strata[(unit, 'datapath')]):4d}")
        return 0

    if args.append:
        if not args.out.is_file():
            print(f"error: {args.out} does not exist")
            return 1
        existing = read_table(args.out)
        wanted = {}
        for item in args.append:
            unit, klass, count = item.split(":")
            wanted[(unit, klass)] = int(count)
    else:
        if args.out.exists():
            print(f"error: {args.out} exists; later draws only add rows (--append)")
            return 1
        existing = []
        wanted = {(unit, klass): SHARE[klass][i] for i, unit in enumerate(FULL_DRAW_UNITS)
                  for klass in ("control", "datapath")}

    taken = {(row["file"], int(row["line"])) for row in existing}
    definitions, best, reach = test_of_module(root)
    rows = []
    with tempfile.TemporaryDirectory() as folder:
        for (unit, klass), count in sorted(wanted.items()):
            items = [i for i in strata[(unit, klass)]
                     if (i.rsplit(":", 1)[0], int(i.rsplit(":", 1)[1])) not in taken]
            if len(items) < count:
                print(f"error: {unit} has {len(items)} {klass} lines, {count} wanted")
                return 1
            stratum = f"{unit}-{klass}-{len(existing)}"
            for item in shuf(items, count, args.seed, stratum, Path(folder)):
                file, line = item.rsplit(":", 1)
                entry = pool[(file, int(line))]
                rng = random.Random(f"{args.seed}/{item}")
                order = list(entry["sites"])
                rng.shuffle(order)
                new = None
                for site in order:
                    new = mutate(entry["text"], site, rng)
                    if new is not None:
                        break
                if new is None:
                    print(f"error: no fault fits {item}")
                    return 1
                rows.append({
                    "file": file, "line": line, "old": entry["text"].strip(), "new": new.strip(),
                    "unit": unit, "class": klass,
                    "test": test_for(root / file, unit, definitions, best, reach)})

    rows.sort(key=lambda r: (UNITS.index(r["unit"]), r["file"], int(r["line"])))
    # Ids of removed rows are never given again
    first = max((int(r["id"][1:]) for r in existing), default=0) + 1
    for number, row in enumerate(rows, first):
        row["id"] = f"m{number:02d}"
    for row in rows:
        if any("\t" in row[c] for c in COLUMNS):
            print(f"error: a tab in {row['file']}:{row['line']}")
            return 1

    args.out.parent.mkdir(parents=True, exist_ok=True)
    if args.append:
        with args.out.open("a") as table:
            for row in rows:
                table.write("\t".join(row[c] for c in COLUMNS) + "\n")
    else:
        with args.out.open("w") as table:
            table.write(HEADER)
            table.write(f"# Drawn by draw.py with seed {args.seed}.\n")
            table.write("\t".join(COLUMNS) + "\n")
            for row in rows:
                table.write("\t".join(row[c] for c in COLUMNS) + "\n")
    for row in rows:
        print(f"{row['id']} {row['unit']:6s} {row['class']:8s} {row['file']}:{row['line']}  "
              f"{row['old']}  ->  {row['new']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
