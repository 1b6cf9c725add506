#!/usr/bin/env python3
# Mutant line draw

import argparse
import pathlib
import re
import subprocess
import sys

# Keep bytecode out of the source tree
sys.dont_write_bytecode = True

import mutant_table

HERE = pathlib.Path(__file__).resolve().parent
ROOT = HERE.parents[1]
RANDOM_SOURCE = HERE / "random.bin"
OPERATORS = HERE / "operators.txt"
TOP_TEST = "test-top-random"

# Units of the slice, matched against file names by longest prefix. Shared
# modules (FIFO, arbiter, SECDED) fall to common.
UNITS = (
    "link", "ingress", "tracker", "tagpipe", "sf", "snoop", "slc", "databuf",
    "memif", "atomic", "stash", "ras_csr",
)
COMMON_UNIT = "common"
SKIP_FILES = ("ehn_pkg.sv", "ehn_top.sv")

# Words in the name of a driven signal that mark it as control
CONTROL_WORDS = {
    "state", "st", "valid", "vld", "ready", "rdy", "sel", "select", "en", "enable",
    "grant", "gnt", "req", "ack", "push", "pop", "full", "empty", "busy", "pend",
    "pending", "stall", "hold", "credit", "credits", "retry", "hit", "miss", "match",
    "done", "start", "fire", "take", "alloc", "free", "lock", "wait", "live", "ptr",
    "count", "cnt", "idle", "keep", "kill", "drop", "replay", "accept", "advance",
    "wake", "flush", "last", "port", "write", "read", "wr", "rd", "issue",
    "want", "then", "next", "run", "load", "win", "way", "idx", "pick", "turn",
    "we", "re", "wen", "ren", "freed",
}

TYPE_WORDS = {
    "logic", "bit", "int", "integer", "reg", "wire", "byte", "shortint", "longint",
    "localparam", "parameter", "typedef", "genvar", "automatic", "static", "const",
    "input", "output", "inout", "var",
}
KEYWORDS = TYPE_WORDS | {
    "if", "else", "case", "casez", "casex", "unique", "unique0", "priority", "begin",
    "end", "endcase", "default", "return", "assign", "for", "foreach", "while", "repeat",
    "inside", "always_comb", "always_ff", "always_latch", "always", "function",
    "endfunction", "module", "endmodule", "posedge", "negedge", "or", "and",
}
LOOP_WORDS = {"for", "foreach", "while", "repeat", "do"}
ASSERT_WORDS = {"assert", "assume", "cover", "property", "endproperty", "sequence", "endsequence"}
LOGIC_SYSTEM_CALLS = {"$clog2", "$bits", "$signed", "$unsigned", "$countones", "$onehot", "$onehot0"}

TOKEN_RE = re.compile(
    r"""
    (?P<space>\s+)
  | (?P<comment>//.*|/\*.*?\*/)
  | (?P<open_comment>/\*.*)
  | (?P<string>"(?:\\.|[^"\\])*")
  | (?P<number>\d+'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+
      | '[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+
      | '[01xXzZ](?![\w'])
      | \d[\d_]*(?:\.\d+)?)
  | (?P<ident>[A-Za-z_][\w$]*|\$[A-Za-z_]\w*|\\\S+)
  | (?P<op><<<=|>>>=|<<<|>>>|===|!==|==\?|!=\?|\|->|\|=>|<->|->|<<=|>>=|<<|>>|<=|>=|==|!=
      |&&|\|\||~&|~\||~\^|\^~|\*\*|\+:|-:|::|\+\+|--|\+=|-=|\*=|/=|%=|&=|\|=|\^=|'\{|.)
    """,
    re.X,
)
OPEN = {"(": ")", "[": "]", "{": "}", "'{": "}"}
CLOSE = {")", "]", "}"}


class Token:
    def __init__(self, kind, text, start, end):
        self.kind = kind
        self.text = text
        self.start = start
        self.end = end
        self.depth = 0
        self.in_select = False


class Line:
    def __init__(self, number, text, tokens, kind, edit_start, condition, statement_start):
        self.number = number
        self.text = text
        self.tokens = tokens
        self.kind = kind
        self.edit_start = edit_start
        self.condition = condition
        self.statement_start = statement_start


def fail(message):
    print(f"draw: {message}", file=sys.stderr)
    sys.exit(2)


def tokenize(text):
    tokens = []
    for match in TOKEN_RE.finditer(text):
        kind = match.lastgroup
        if kind == "space":
            continue
        tokens.append(Token(kind, match.group(), match.start(), match.end()))
    return tokens


def code_of(tokens):
    return [token for token in tokens if token.kind not in ("comment", "open_comment")]


def set_depths(code):
    # Mark each token with its bracket depth and whether it sits in a bit
    # select or a cast width, where a change alters a width, not a value
    stack = []
    for index, token in enumerate(code):
        if token.text in CLOSE:
            opener = stack.pop() if stack else None
            token.depth = len(stack)
            cast = index + 1 < len(code) and code[index + 1].text == "'"
            if opener is not None and opener[0] == "(" and cast:
                for inner in code[opener[1] : index + 1]:
                    inner.in_select = True
        else:
            token.depth = len(stack)
        if any(kind == "[" for kind, _ in stack):
            token.in_select = True
        if token.text in OPEN:
            stack.append(("[" if token.text == "[" else token.text, index))
    return len(stack)


def paren_delta(code):
    delta = 0
    for token in code:
        if token.text in OPEN:
            delta += 1
        elif token.text in CLOSE:
            delta -= 1
    return delta


def is_operand_end(token):
    return token.kind in ("ident", "number") and token.text not in KEYWORDS or token.text in CLOSE


def words_of(tokens):
    words = set()
    for token in tokens:
        if token.kind == "ident" and token.text not in KEYWORDS and not token.in_select:
            words.update(part for part in token.text.lower().split("_") if part)
    return words


def is_declaration(code):
    first = code[0].text
    if first in TYPE_WORDS:
        return True
    if len(code) > 1 and code[0].kind == "ident" and first not in KEYWORDS:
        second = code[1]
        if second.kind == "ident" and second.text not in KEYWORDS:
            return True
        if second.text == "::":
            return True
    return False


def assignment_index(code, start):
    for index in range(start, len(code)):
        token = code[index]
        if token.depth == 0 and token.text in ("=", "<="):
            return index
    return None


def scan(path):
    """Return the logic lines of one file and the count of logic lines."""
    lines = path.read_text().splitlines()
    result = []
    logic_lines = 0
    region = None
    depth = 0
    in_block_comment = False
    in_assert = False
    in_assert_section = False
    statement_kind = None
    condition_open = 0
    in_reset = False
    reset_level = 0

    for number, raw in enumerate(lines, start=1):
        text = raw.strip()

        # Skip block comments
        if in_block_comment:
            if "*/" in text:
                in_block_comment = False
            continue
        tokens = tokenize(text)
        if tokens and tokens[-1].kind == "open_comment":
            in_block_comment = True
        if re.match(r"//\s*Assertions\b", text):
            in_assert_section = True
        code = code_of(tokens)
        if not code:
            continue
        first = code[0].text

        # Track modules and the assertion section at their end
        if first in ("module", "endmodule"):
            in_assert_section = False
            region = None
            continue
        if in_assert_section:
            continue

        # Skip assertions, with their labels and action blocks
        names = {token.text for token in code}
        if in_assert or names & ASSERT_WORDS:
            in_assert = ";" not in names
            continue
        if len(code) == 2 and code[0].kind == "ident" and code[1].text == ":" and region is None:
            continue

        # Enter a region of logic
        if region is None:
            if first in ("always_comb", "always_ff", "always_latch", "always"):
                in_reset = False
                depth = sum(t.text == "begin" for t in code) - sum(t.text == "end" for t in code)
                region = "always" if depth > 0 or ";" not in names else None
                statement_kind = None
                condition_open = 0
                continue
            if first == "function":
                region = "function" if ";" in names else "function_header"
                statement_kind = None
                condition_open = 0
                continue
            if first != "assign":
                continue
            region = "assign"
            statement_kind = None
        elif region == "function_header":
            if ";" in names:
                region = "function"
            continue
        elif region == "function" and first == "endfunction":
            region = None
            continue

        # Leave the region after this line, and note the reset branch
        leave = False
        started_in_reset = in_reset
        if region == "always":
            for position, token in enumerate(code):
                if token.text == "begin":
                    depth += 1
                elif token.text == "end":
                    depth -= 1
                    if in_reset and depth <= reset_level:
                        in_reset = False
                        if all(t.text == "end" for t in code[:position]):
                            started_in_reset = False
            leave = depth <= 0
            resets = any(t.kind == "ident" and t.text.endswith("rst_n") for t in code)
            if resets and "if" in names and "begin" in names:
                in_reset = True
                reset_level = depth - 1
        elif region == "assign":
            leave = ";" in names
        logic_lines += 1

        # Leave reset values out. A fault there is killed by every test when
        # it is control state, and a data register is written before use.
        if started_in_reset:
            if leave:
                region = None
            continue

        line = classify(number, text, tokens, code, statement_kind, condition_open)
        if line is not None:
            result.append(line)
            if line.condition:
                if condition_open > 0:
                    condition_open += paren_delta(code)
                else:
                    condition_open = max(0, paren_delta(code[line.edit_start:]))
            statement_kind = None
            if not line.condition and ";" not in names:
                statement_kind = line.kind
        else:
            statement_kind = None if ";" in names else statement_kind
            condition_open = max(0, condition_open + paren_delta(code)) if condition_open else 0
        if leave:
            region = None
            statement_kind = None
            condition_open = 0

    return result, logic_lines


def classify(number, text, tokens, code, statement_kind, condition_open):
    names = {token.text for token in code}
    set_depths(code)

    # Lines no operator may touch
    if any(token.kind == "string" for token in code):
        return None
    if any(t.text.startswith("$") and t.text not in LOGIC_SYSTEM_CALLS for t in code):
        return None
    if names & LOOP_WORDS or names & ASSERT_WORDS:
        return None

    # Leave out the reset condition and lint sinks
    if any(token.kind == "ident" and token.text.endswith("rst_n") for token in code):
        return None
    if any(token.kind == "ident" and token.text.startswith("unused") for token in code):
        return None

    # Continue a statement or a condition from the line above
    if statement_kind is not None:
        return Line(number, text, tokens, statement_kind, 0, False, False)
    if condition_open > 0:
        return Line(number, text, tokens, "control", 0, True, False)

    # Skip case labels, then find the statement
    index = 0
    while index < len(code) and code[index].text in ("end", "else", "begin"):
        index += 1
    if (
        index + 1 < len(code)
        and code[index + 1].text == ":"
        and (code[index].kind in ("ident", "number") or code[index].text == "default")
    ):
        index += 2
    while index < len(code) and code[index].text in ("unique", "unique0", "priority", "begin"):
        index += 1
    if index >= len(code):
        return None
    head = code[index]

    if head.text in ("if", "case", "casez", "casex"):
        return Line(number, text, tokens, "control", index, True, False)
    if head.text == "return":
        return Line(number, text, tokens, "data", index + 1, False, True)
    if head.text == "assign":
        index += 1
    if is_declaration(code[index:]):
        return None
    target = assignment_index(code, index)
    if target is None:
        return None
    kind = "control" if words_of(code[index:target]) & CONTROL_WORDS else "data"
    return Line(number, text, tokens, kind, target + 1, False, True)


# Operators

def token_sites(line, source, replace):
    code = code_of(line.tokens)
    sites = []
    for index in range(line.edit_start, len(code)):
        token = code[index]
        if token.text != source:
            continue
        if source == "<=" and token.depth < 1 and not line.statement_start:
            continue
        if source in ("<", "<=", ">", ">=") and token.in_select:
            continue
        sites.append(splice(line.text, token.start, token.end, replace))
    return sites


def plus_minus_sites(line, source, replace):
    code = code_of(line.tokens)
    sites = []
    for index in range(max(line.edit_start, 1), len(code) - 1):
        token = code[index]
        following = code[index + 1]
        if token.text != source or not is_operand_end(code[index - 1]):
            continue
        if following.kind != "number" or literal_value(following.text) != 1:
            continue
        if token.in_select:
            continue
        sites.append(splice(line.text, token.start, token.end, replace))
    return sites


def negate_if_sites(line):
    if not line.condition or line.statement_start:
        return []
    code = code_of(line.tokens)
    start = line.edit_start
    if start + 1 >= len(code) or code[start].text != "if" or code[start + 1].text != "(":
        return []
    close = matching_close(code, start + 1)
    if close is None:
        return []
    inner_start = code[start + 2].start
    inner_end = code[close - 1].end
    inner = line.text[inner_start:inner_end]
    return [line.text[:inner_start] + "!(" + inner + ")" + line.text[inner_end:]]


def matching_close(code, open_index):
    level = 0
    for index in range(open_index, len(code)):
        if code[index].text in OPEN:
            level += 1
        elif code[index].text in CLOSE:
            level -= 1
            if level == 0:
                return index
    return None


def drop_or_sites(line, operator):
    code = code_of(line.tokens)
    stops = {"||", "?", ":", ";", ","}
    if operator == "|":
        stops |= {"|", "&&", "|->", "|=>"}
    sites = []
    for index in range(max(line.edit_start, 1), len(code)):
        token = code[index]
        if token.text != operator or not is_operand_end(code[index - 1]):
            continue
        end = operand_end(code, index + 1, token.depth, stops)
        if end is None or end == index + 1:
            continue
        left = code[index - 1].end
        sites.append(line.text[:left] + line.text[code[end - 1].end:])
    return sites


def operand_end(code, start, depth, stops):
    for index in range(start, len(code)):
        token = code[index]
        if token.depth < depth and token.text in CLOSE:
            return index
        if token.depth == depth and token.text in stops:
            return index
    return None


def swap_ternary_sites(line):
    code = code_of(line.tokens)
    marks = [index for index, token in enumerate(code) if token.text == "?"]
    if len(marks) != 1 or marks[0] < line.edit_start:
        return []
    mark = marks[0]
    depth = code[mark].depth
    colon = None
    for index in range(mark + 1, len(code)):
        token = code[index]
        if token.depth < depth:
            return []
        if token.depth == depth and token.text == ":":
            colon = index
            break
    if colon is None or colon == mark + 1:
        return []
    end = operand_end(code, colon + 1, depth, {";", ",", "?"})
    if end is None or end == colon + 1 or code[end].text == "?":
        return []
    first = (code[mark + 1].start, code[colon - 1].end)
    second = (code[colon + 1].start, code[end - 1].end)
    first_text = line.text[first[0] : first[1]]
    second_text = line.text[second[0] : second[1]]
    if first_text == second_text:
        return []
    return [
        line.text[: first[0]]
        + second_text
        + line.text[first[1] : second[0]]
        + first_text
        + line.text[second[1] :]
    ]


def literal_value(text):
    match = re.fullmatch(r"(\d+)?'[sS]?([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if match:
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(2).lower()]
        return int(match.group(3).replace("_", ""), base)
    if re.fullmatch(r"\d[\d_]*", text):
        return int(text.replace("_", ""))
    return None


def off_by_one(text):
    match = re.fullmatch(r"(\d+)'([sS]?)([bBoOdDhH])([0-9a-fA-F]+)", text)
    if match:
        width = int(match.group(1))
        radix = match.group(3)
        base = {"b": 2, "o": 8, "d": 10, "h": 16}[radix.lower()]
        value = int(match.group(4), base)
        value = value + 1 if value + 1 < 2**width else value - 1
        digits = {2: "b", 8: "o", 10: "d", 16: "x"}[base]
        body = format(value, digits)
        if base != 10:
            body = body.zfill(len(match.group(4)))
        if radix.isupper() or match.group(4).isupper():
            body = body.upper()
        return f"{width}'{match.group(2)}{radix}{body}"
    if re.fullmatch(r"\d+", text):
        return str(int(text) + 1)
    return None


def const_sites(line):
    code = code_of(line.tokens)
    sites = []
    for index in range(line.edit_start, len(code)):
        token = code[index]
        if token.kind != "number" or token.in_select:
            continue
        if token.text in ("1'b0", "1'b1", "'0", "'1"):
            continue
        if index + 1 < len(code) and code[index + 1].text in ("{", "'", "'{"):
            continue
        if index > 0 and code[index - 1].text in ("#", "'"):
            continue
        replacement = off_by_one(token.text)
        if replacement is None or replacement == token.text:
            continue
        sites.append(splice(line.text, token.start, token.end, replacement))
    return sites


def splice(text, start, end, replacement):
    return text[:start] + replacement + text[end:]


SPECIAL = {
    "plus-to-minus": lambda line, source, replace: plus_minus_sites(line, "+", "-"),
    "minus-to-plus": lambda line, source, replace: plus_minus_sites(line, "-", "+"),
    "negate-if": lambda line, source, replace: negate_if_sites(line),
    "drop-or-term": lambda line, source, replace: drop_or_sites(line, "||"),
    "drop-bit-or-term": lambda line, source, replace: drop_or_sites(line, "|"),
    "swap-ternary": lambda line, source, replace: swap_ternary_sites(line),
    "const-off-by-one": lambda line, source, replace: const_sites(line),
}
TOKEN_OPERATORS = {
    "eq-to-ne", "ne-to-eq", "land-to-lor", "lor-to-land", "or-to-and", "and-to-or",
    "lt-to-le", "le-to-lt", "gt-to-ge", "ge-to-gt", "one-to-zero", "zero-to-one",
    "fill-one-to-zero", "fill-zero-to-one",
}


def read_operators():
    operators = []
    for number, raw in enumerate(OPERATORS.read_text().splitlines(), start=1):
        if not raw.strip() or raw.startswith("#"):
            continue
        fields = raw.split("\t")
        if len(fields) != 3:
            fail(f"{OPERATORS}:{number}: expected name, match and replacement")
        name, source, replace = fields
        if name in SPECIAL:
            handler = SPECIAL[name]
        elif name in TOKEN_OPERATORS:
            handler = token_sites
        else:
            fail(f"{OPERATORS}:{number}: unknown operator {name}")
        operators.append((name, source, replace, handler))
    return operators


def sites_of(line, operators):
    sites = []
    for name, source, replace, handler in operators:
        for new in handler(line, source, replace):
            if new != line.text:
                sites.append((name, new))
    return sites


# Units and tests

def unit_of(path):
    stem = path.stem[len("ehn_") :]
    matches = [unit for unit in UNITS if stem == unit or stem.startswith(unit + "_")]
    return max(matches, key=len) if matches else COMMON_UNIT


def test_of(root, unit):
    fragment = root / "dv" / "unit" / unit / "test.mk"
    if fragment.is_file() and re.search(rf"^test-{unit}\s*:", fragment.read_text(), re.M):
        return f"test-{unit}"
    return TOP_TEST


def unit_files(root):
    files = []
    for path in sorted((root / "rtl").glob("ehn_*.sv")):
        if path.name in SKIP_FILES or path.stem.endswith("_pkg"):
            continue
        files.append(path)
    return files


# Draw

def shuffle(items):
    # Permute with shuf on the committed random source, so a draw is repeatable
    if not RANDOM_SOURCE.is_file():
        fail(f"{RANDOM_SOURCE} is missing")
    result = subprocess.run(
        ["shuf", f"--random-source={RANDOM_SOURCE}"],
        input="".join(item + "\n" for item in items),
        capture_output=True,
        text=True,
    )
    if result.returncode != 0:
        fail(f"shuf failed: {result.stderr.strip()}")
    return result.stdout.splitlines()


def apportion(total, sizes):
    # Split total in proportion to sizes, largest remainder first
    whole = sum(sizes.values())
    if whole == 0:
        return {unit: 0 for unit in sizes}
    exact = {unit: total * size / whole for unit, size in sizes.items()}
    shares = {unit: int(value) for unit, value in exact.items()}
    order = sorted(sizes, key=lambda unit: (-(exact[unit] - shares[unit]), unit))
    for unit in order[: total - sum(shares.values())]:
        shares[unit] += 1
    return shares


def split_kinds(shares):
    # Half of each share is control; odd shares alternate to keep the total even
    quotas = {}
    extra_control = True
    for unit in sorted(shares):
        share = shares[unit]
        control = share // 2
        if share % 2:
            control += 1 if extra_control else 0
            extra_control = not extra_control
        quotas[(unit, "control")] = control
        quotas[(unit, "data")] = share - control
    return quotas


def mark_gone(root, rows):
    changed = 0
    for row in rows:
        if row["status"] in ("gone", "no-build"):
            continue
        path = root / row["file"]
        count = 0
        if path.is_file():
            count = sum(line.strip() == row["old"] for line in path.read_text().splitlines())
        if count == 0:
            print(f"draw: {row['id']} {row['file']}: line is gone, marked gone")
            row["status"] = "gone"
            changed += 1
    return changed


def draw(root, rows, count, only_units, operators):
    files = unit_files(root)
    if not files:
        fail(f"no unit RTL under {root / 'rtl'}")

    # Collect candidate lines, unique in their file and not already drawn
    taken = {(row["file"], row["old"]) for row in rows}
    candidates = {}
    sizes = {}
    for path in files:
        unit = unit_of(path)
        if only_units and unit not in only_units:
            continue
        relative = path.relative_to(root).as_posix()
        lines, logic_lines = scan(path)
        sizes[unit] = sizes.get(unit, 0) + logic_lines
        texts = [line.strip() for line in path.read_text().splitlines()]
        usable = 0
        for line in lines:
            if texts.count(line.text) != 1 or (relative, line.text) in taken:
                continue
            if "\t" in line.text:
                continue
            sites = sites_of(line, operators)
            if not sites:
                continue
            key = f"{relative}:{line.number}"
            candidates[key] = (unit, relative, line, sites)
            usable += 1
        print(f"draw: {relative}: {unit}, {logic_lines} logic lines, {usable} candidates")
    if only_units and set(only_units) - set(sizes):
        fail(f"no RTL for units {' '.join(sorted(set(only_units) - set(sizes)))}")

    # Apportion by logic size, half control
    shares = apportion(count, sizes)
    quotas = split_kinds(shares)
    for unit in sorted(shares):
        print(
            f"draw: {unit}: {sizes[unit]} logic lines, {shares[unit]} mutants"
            f" ({quotas[(unit, 'control')]} control, {quotas[(unit, 'data')]} data)"
        )

    # Draw once with shuf, then fill each unit and kind in the shuffled order
    order = shuffle(sorted(candidates, key=lambda key: (key.split(":")[0], int(key.split(":")[1]))))
    chosen = []
    for key in order:
        unit, _, line, _ = candidates[key]
        if quotas.get((unit, line.kind), 0) > 0:
            quotas[(unit, line.kind)] -= 1
            chosen.append(key)

    # A unit short of one kind takes the other
    for key in order:
        unit, _, line, _ = candidates[key]
        other = "data" if line.kind == "control" else "control"
        if key not in chosen and quotas.get((unit, other), 0) > 0:
            quotas[(unit, other)] -= 1
            chosen.append(key)
    short = {key: value for key, value in quotas.items() if value > 0}
    for (unit, kind), value in sorted(short.items()):
        print(f"draw: {unit} has {value} {kind} mutants fewer than its share")

    # Pick each line's fault, the least used operator first
    used = {name: 0 for name, _, _, _ in operators}
    for row in rows:
        if row["operator"] in used:
            used[row["operator"]] += 1
    rank = {name: position for position, (name, _, _, _) in enumerate(operators)}
    next_number = max((mutant_table.id_number(row["id"]) for row in rows), default=0) + 1
    chosen.sort(key=lambda key: (key.split(":")[0], int(key.split(":")[1])))
    added = []
    for key in chosen:
        unit, relative, line, sites = candidates[key]
        name, new = min(sites, key=lambda site: (used[site[0]], rank[site[0]]))
        used[name] += 1
        row = {
            "id": mutant_table.id_name(next_number),
            "unit": unit,
            "file": relative,
            "old": line.text,
            "new": new,
            "kind": line.kind,
            "test": test_of(root, unit),
            "status": "open",
            "operator": name,
            "note": "",
        }
        next_number += 1
        added.append(row)
        print(f"draw: {row['id']} {unit} {key} {line.kind} {name}: {line.text} -> {new}")
    return added


def main():
    parser = argparse.ArgumentParser(description="Draw mutant lines into the mutant table.")
    parser.add_argument("--table", default=str(HERE / "table.tsv"), help="table to extend")
    parser.add_argument("--root", default=str(ROOT), help="repository root")
    parser.add_argument("--count", type=int, default=0, help="rows to add")
    parser.add_argument("--units", nargs="*", default=[], help="draw only for these units")
    parser.add_argument("--check", action="store_true", help="only mark rows whose line is gone")
    args = parser.parse_args()

    root = pathlib.Path(args.root).resolve()
    table = pathlib.Path(args.table)
    if args.count <= 0 and not args.check:
        fail("give --count N to add rows, or --check")
    if args.count > 0 and args.check:
        fail("--count and --check do not go together")

    try:
        rows = mutant_table.read(table) if table.exists() else []
    except mutant_table.TableError as error:
        fail(str(error))

    # Mark rows whose line is gone; they are never redrawn
    changed = mark_gone(root, rows)

    added = []
    if args.count > 0:
        operators = read_operators()
        added = draw(root, rows, args.count, args.units, operators)

    mutant_table.write(table, rows + added)
    control = sum(row["kind"] == "control" for row in added)
    print(
        f"draw: {table}: {len(added)} rows added ({control} control,"
        f" {len(added) - control} data), {changed} marked gone, {len(rows) + len(added)} in all"
    )


if __name__ == "__main__":
    main()
