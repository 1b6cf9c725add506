#!/usr/bin/env python3
# Mutant line draw

import argparse
import pathlib
import re
import subprocess
import sys
from types import SimpleNamespace

sys.dont_write_bytecode = True
import mutant_table

HERE = pathlib.Path(__file__).resolve().parent
UNITS = ("link", "ingress", "tracker", "tagpipe", "sf", "snoop", "slc", "databuf", "memif", "atomic", "stash",
         "ras_csr", "dvm")

# Words in the name of a driven signal that make its line control
CONTROL_WORDS = set("""state st valid vld ready rdy sel select en enable grant gnt req ack push pop full empty busy
    pend pending stall hold credit credits retry hit miss match done start fire take alloc free lock wait live ptr
    count cnt idle keep kill drop replay accept advance wake flush last port write read wr rd issue want then next
    run load win way idx pick turn we re wen ren freed""".split())
TYPE_WORDS = set("""logic bit int integer reg wire byte shortint longint localparam parameter typedef genvar automatic
    static const input output inout var""".split())
KEYWORDS = TYPE_WORDS | set("""if else case casez casex unique unique0 priority begin end endcase default return
    assign for foreach while repeat inside always_comb always_ff always_latch always function endfunction module
    endmodule posedge negedge or and""".split())
LOOP_WORDS = {"for", "foreach", "while", "repeat", "do"}
ASSERT_WORDS = {"assert", "assume", "cover", "property", "endproperty", "sequence", "endsequence"}
LOGIC_CALLS = {"$clog2", "$bits", "$signed", "$unsigned", "$countones", "$onehot", "$onehot0"}

TOKEN_RE = re.compile(r"""
    (?P<space>\s+)
  | (?P<comment>//.*|/\*.*?\*/)
  | (?P<open_comment>/\*.*)
  | (?P<string>"(?:\\.|[^"\\])*")
  | (?P<number>\d+'[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+ | '[sS]?[bBoOdDhH][0-9a-fA-FxXzZ?_]+ | '[01xXzZ](?![\w'])
      | \d[\d_]*(?:\.\d+)?)
  | (?P<ident>[A-Za-z_][\w$]*|\$[A-Za-z_]\w*|\\\S+)
  | (?P<op><<<=|>>>=|<<<|>>>|===|!==|==\?|!=\?|\|->|\|=>|<->|->|<<=|>>=|<<|>>|<=|>=|==|!=
      |&&|\|\||~&|~\||~\^|\^~|\*\*|\+:|-:|::|\+\+|--|\+=|-=|\*=|/=|%=|&=|\|=|\^=|'\{|.)
    """, re.X)
OPEN = {"(", "[", "{", "'{"}
CLOSE = {")", "]", "}"}


def tokenize(text):
    return [SimpleNamespace(kind=m.lastgroup, text=m.group(), start=m.start(), end=m.end(), depth=0, in_select=False)
            for m in TOKEN_RE.finditer(text) if m.lastgroup != "space"]


def code_of(tokens):
    return [t for t in tokens if t.kind not in ("comment", "open_comment")]


# Mark bracket depth, and tokens in a bit select or cast width, where a change alters a width
def set_depths(code):
    stack = []
    for index, token in enumerate(code):
        if token.text in CLOSE:
            opener = stack.pop() if stack else None
            if opener and opener[0] == "(" and index + 1 < len(code) and code[index + 1].text == "'":
                for inner in code[opener[1]:index + 1]:
                    inner.in_select = True
        token.depth = len(stack)
        if any(kind == "[" for kind, _ in stack):
            token.in_select = True
        if token.text in OPEN:
            stack.append((token.text, index))


def paren_delta(code):
    return sum(t.text in OPEN for t in code) - sum(t.text in CLOSE for t in code)


def operand_end(token):
    return token.kind in ("ident", "number") and token.text not in KEYWORDS or token.text in CLOSE


# Logic lines of one file, and its count of logic lines
def scan(path):
    result, logic_lines = [], 0
    region, depth, reset_level = None, 0, 0
    in_comment = in_assert = in_assert_section = in_reset = False
    statement_kind, condition_open = None, 0
    for number, raw in enumerate(path.read_text().splitlines(), start=1):
        text = raw.strip()
        if in_comment:
            in_comment = "*/" not in text
            continue
        tokens = tokenize(text)
        in_comment = bool(tokens) and tokens[-1].kind == "open_comment"
        if re.match(r"//\s*Assertions\b", text):
            in_assert_section = True
        code = code_of(tokens)
        if not code:
            continue
        first, names = code[0].text, {t.text for t in code}

        # Skip module boundaries, assertions and labels
        if first in ("module", "endmodule"):
            in_assert_section, region = False, None
            continue
        if in_assert_section:
            continue
        if in_assert or names & ASSERT_WORDS:
            in_assert = ";" not in names
            continue
        if len(code) == 2 and code[0].kind == "ident" and code[1].text == ":" and region is None:
            continue

        # Enter or leave a region of logic
        if region is None:
            if first in ("always_comb", "always_ff", "always_latch", "always"):
                in_reset = False
                depth = sum(t.text == "begin" for t in code) - sum(t.text == "end" for t in code)
                region = "always" if depth > 0 or ";" not in names else None
                statement_kind, condition_open = None, 0
                continue
            if first == "function":
                region = "function" if ";" in names else "function_header"
                statement_kind, condition_open = None, 0
                continue
            if first != "assign":
                continue
            region, statement_kind = "assign", None
        elif region == "function_header":
            region = "function" if ";" in names else region
            continue
        elif region == "function" and first == "endfunction":
            region = None
            continue

        # Track the reset branch of a register block
        leave, started_in_reset = False, in_reset
        if region == "always":
            for position, token in enumerate(code):
                depth += (token.text == "begin") - (token.text == "end")
                if token.text == "end" and in_reset and depth <= reset_level:
                    in_reset = False
                    if all(t.text == "end" for t in code[:position]):
                        started_in_reset = False
            leave = depth <= 0
            if any(t.kind == "ident" and t.text.endswith("rst_n") for t in code) and {"if", "begin"} <= names:
                in_reset, reset_level = True, depth - 1
        elif region == "assign":
            leave = ";" in names
        logic_lines += 1
        if started_in_reset:
            region = None if leave else region
            continue

        line = classify(number, text, tokens, code, statement_kind, condition_open)
        if line:
            result.append(line)
            if line.condition:
                condition_open = (condition_open + paren_delta(code) if condition_open > 0
                                  else max(0, paren_delta(code[line.edit_start:])))
            statement_kind = line.kind if not line.condition and ";" not in names else None
        else:
            statement_kind = None if ";" in names else statement_kind
            condition_open = max(0, condition_open + paren_delta(code)) if condition_open else 0
        if leave:
            region, statement_kind, condition_open = None, None, 0
    return result, logic_lines


def classify(number, text, tokens, code, statement_kind, condition_open):
    names = {t.text for t in code}
    set_depths(code)
    line = lambda kind, start, condition, statement: SimpleNamespace(
        number=number, text=text, tokens=tokens, kind=kind, edit_start=start, condition=condition,
        statement_start=statement)

    # Leave out strings, system tasks, loops, resets and lint sinks
    if any(t.kind == "string" or t.text.startswith("$") and t.text not in LOGIC_CALLS for t in code):
        return None
    if names & (LOOP_WORDS | ASSERT_WORDS):
        return None
    if any(t.kind == "ident" and (t.text.endswith("rst_n") or t.text.startswith("unused")) for t in code):
        return None

    # Continue a statement or condition from the line above
    if statement_kind is not None:
        return line(statement_kind, 0, False, False)
    if condition_open > 0:
        return line("control", 0, True, False)

    # Skip case labels and find the statement
    index = 0
    while index < len(code) and code[index].text in ("end", "else", "begin"):
        index += 1
    if (index + 1 < len(code) and code[index + 1].text == ":"
            and (code[index].kind in ("ident", "number") or code[index].text == "default")):
        index += 2
    while index < len(code) and code[index].text in ("unique", "unique0", "priority", "begin"):
        index += 1
    if index >= len(code):
        return None
    if code[index].text in ("if", "case", "casez", "casex"):
        return line("control", index, True, False)
    if code[index].text == "return":
        return line("data", index + 1, False, True)
    index += code[index].text == "assign"

    # Leave out declarations
    head = code[index:]
    if head[0].text in TYPE_WORDS or (len(head) > 1 and head[0].kind == "ident" and head[0].text not in KEYWORDS
                                      and (head[1].kind == "ident" and head[1].text not in KEYWORDS
                                           or head[1].text == "::")):
        return None
    target = next((k for k in range(index, len(code)) if code[k].depth == 0 and code[k].text in ("=", "<=")), None)
    if target is None:
        return None
    words = {part for t in code[index:target] if t.kind == "ident" and t.text not in KEYWORDS and not t.in_select
             for part in t.text.lower().split("_") if part}
    return line("control" if words & CONTROL_WORDS else "data", target + 1, False, True)


# Sites of each operator on a line

def splice(text, start, end, replacement):
    return text[:start] + replacement + text[end:]


def token_sites(line, code, source, replace):
    return [splice(line.text, t.start, t.end, replace) for t in code[line.edit_start:]
            if t.text == source and not (source == "<=" and t.depth < 1 and not line.statement_start)
            and not (source in ("<", "<=", ">", ">=") and t.in_select)]


def plus_minus_sites(line, code, source, replace):
    return [splice(line.text, code[k].start, code[k].end, replace) for k in range(max(line.edit_start, 1), len(code) - 1)
            if code[k].text == source and operand_end(code[k - 1]) and code[k + 1].kind == "number"
            and literal_value(code[k + 1].text) == 1 and not code[k].in_select]


def matching_close(code, open_index):
    level = 0
    for index in range(open_index, len(code)):
        level += (code[index].text in OPEN) - (code[index].text in CLOSE)
        if code[index].text in CLOSE and level == 0:
            return index
    return None


def negate_if_sites(line, code, source, replace):
    start = line.edit_start
    if (not line.condition or line.statement_start or start + 1 >= len(code) or code[start].text != "if"
            or code[start + 1].text != "("):
        return []
    close = matching_close(code, start + 1)
    if close is None:
        return []
    inner_start, inner_end = code[start + 2].start, code[close - 1].end
    return [line.text[:inner_start] + "!(" + line.text[inner_start:inner_end] + ")" + line.text[inner_end:]]


def term_end(code, start, depth, stops):
    for index in range(start, len(code)):
        if code[index].depth < depth and code[index].text in CLOSE or code[index].depth == depth and code[index].text in stops:
            return index
    return None


def drop_or_sites(line, code, source, replace):
    operator = source.split()[1]
    stops = {"||", "?", ":", ";", ","} | ({"|", "&&", "|->", "|=>"} if operator == "|" else set())
    sites = []
    for index in range(max(line.edit_start, 1), len(code)):
        if code[index].text != operator or not operand_end(code[index - 1]):
            continue
        end = term_end(code, index + 1, code[index].depth, stops)
        if end is not None and end != index + 1:
            sites.append(line.text[:code[index - 1].end] + line.text[code[end - 1].end:])
    return sites


def swap_ternary_sites(line, code, source, replace):
    marks = [k for k, t in enumerate(code) if t.text == "?"]
    if len(marks) != 1 or marks[0] < line.edit_start:
        return []
    mark, depth, colon = marks[0], code[marks[0]].depth, None
    for index in range(mark + 1, len(code)):
        if code[index].depth < depth:
            return []
        if code[index].depth == depth and code[index].text == ":":
            colon = index
            break
    if colon is None or colon == mark + 1:
        return []
    end = term_end(code, colon + 1, depth, {";", ",", "?"})
    if end is None or end == colon + 1 or code[end].text == "?":
        return []
    first = line.text[code[mark + 1].start:code[colon - 1].end]
    second = line.text[code[colon + 1].start:code[end - 1].end]
    if first == second:
        return []
    return [line.text[:code[mark + 1].start] + second + line.text[code[colon - 1].end:code[colon + 1].start] + first
            + line.text[code[end - 1].end:]]


def literal_value(text):
    match = re.fullmatch(r"(\d+)?'[sS]?([bBoOdDhH])([0-9a-fA-F_]+)", text)
    if match:
        return int(match.group(3).replace("_", ""), {"b": 2, "o": 8, "d": 10, "h": 16}[match.group(2).lower()])
    return int(text.replace("_", "")) if re.fullmatch(r"\d[\d_]*", text) else None


def off_by_one(text):
    match = re.fullmatch(r"(\d+)'([sS]?)([bBoOdDhH])([0-9a-fA-F]+)", text)
    if not match:
        return str(int(text) + 1) if re.fullmatch(r"\d+", text) else None
    width, sign, radix, digits = match.groups()
    base = {"b": 2, "o": 8, "d": 10, "h": 16}[radix.lower()]
    value = int(digits, base)
    value = value + 1 if value + 1 < 2 ** int(width) else value - 1
    body = format(value, {2: "b", 8: "o", 10: "d", 16: "x"}[base])
    body = body if base == 10 else body.zfill(len(digits))
    body = body.upper() if radix.isupper() or digits.isupper() else body
    return f"{width}'{sign}{radix}{body}"


def const_sites(line, code, source, replace):
    sites = []
    for index in range(line.edit_start, len(code)):
        token = code[index]
        if (token.kind != "number" or token.in_select or token.text in ("1'b0", "1'b1", "'0", "'1")
                or index + 1 < len(code) and code[index + 1].text in ("{", "'", "'{")
                or index > 0 and code[index - 1].text in ("#", "'")):
            continue
        replacement = off_by_one(token.text)
        if replacement not in (None, token.text):
            sites.append(splice(line.text, token.start, token.end, replacement))
    return sites


SITES = {"plus-to-minus": plus_minus_sites, "minus-to-plus": plus_minus_sites, "negate-if": negate_if_sites,
         "drop-or-term": drop_or_sites, "drop-bit-or-term": drop_or_sites, "swap-ternary": swap_ternary_sites,
         "const-off-by-one": const_sites}
TOKEN_OPERATORS = ("eq-to-ne", "ne-to-eq", "land-to-lor", "lor-to-land", "or-to-and", "and-to-or", "lt-to-le",
                   "le-to-lt", "gt-to-ge", "ge-to-gt", "one-to-zero", "zero-to-one", "fill-one-to-zero",
                   "fill-zero-to-one")


def read_operators():
    operators = []
    for raw in (HERE / "operators.txt").read_text().splitlines():
        if raw.strip() and not raw.startswith("#"):
            name, source, replace = raw.split("\t")
            if name not in SITES and name not in TOKEN_OPERATORS:
                raise SystemExit(f"draw: unknown operator {name}")
            if name in ("plus-to-minus", "minus-to-plus"):
                source, replace = source.split()[0], replace.split()[0]
            operators.append((name, source, replace, SITES.get(name, token_sites)))
    return operators


def sites_of(line, operators):
    code = code_of(line.tokens)
    return [(name, new) for name, source, replace, sites in operators for new in sites(line, code, source, replace)
            if new != line.text]


# Draw

def unit_of(path):
    stem = path.stem[len("ehn_"):]
    matches = [unit for unit in UNITS if stem == unit or stem.startswith(unit + "_")]
    return max(matches, key=len) if matches else "common"


def test_of(root, unit):
    fragment = root / "dv" / "unit" / unit / "test.mk"
    found = fragment.is_file() and re.search(rf"^test-{unit}\s*:", fragment.read_text(), re.M)
    return f"test-{unit}" if found else "test-top-random"


def shares_of(count, sizes):
    # Apportion by logic lines, largest remainder first, then half of each share control
    exact = {unit: count * size / sum(sizes.values()) for unit, size in sizes.items()}
    shares = {unit: int(value) for unit, value in exact.items()}
    for unit in sorted(sizes, key=lambda unit: (shares[unit] - exact[unit], unit))[:count - sum(shares.values())]:
        shares[unit] += 1
    quotas, extra = {}, True
    for unit in sorted(shares):
        control = shares[unit] // 2 + (shares[unit] % 2 if extra else 0)
        extra ^= shares[unit] % 2 == 1
        quotas[(unit, "control")], quotas[(unit, "data")] = control, shares[unit] - control
    return quotas


def draw(root, rows, count, units, operators):
    taken = {(row["file"], row["old"]) for row in rows}
    candidates, sizes = {}, {}
    for path in sorted((root / "rtl").glob("ehn_*.sv")):
        unit = unit_of(path)
        if path.name == "ehn_top.sv" or path.stem.endswith("_pkg") or units and unit not in units:
            continue
        relative = path.relative_to(root).as_posix()
        lines, logic_lines = scan(path)
        sizes[unit] = sizes.get(unit, 0) + logic_lines
        texts = [text.strip() for text in path.read_text().splitlines()]
        for line in lines:
            if texts.count(line.text) == 1 and (relative, line.text) not in taken and "\t" not in line.text:
                sites = sites_of(line, operators)
                if sites:
                    candidates[f"{relative}:{line.number}"] = (unit, relative, line, sites)
        print(f"draw: {relative}: {unit}, {logic_lines} logic lines")

    # Shuffle once with shuf on the committed random source, then fill each unit and kind in that order
    quotas = shares_of(count, sizes)
    by_place = lambda key: (key.split(":")[0], int(key.split(":")[1]))
    order = subprocess.run(["shuf", f"--random-source={HERE / 'random.bin'}"], check=True, capture_output=True,
                           text=True, input="".join(key + "\n" for key in sorted(candidates, key=by_place)))
    order = order.stdout.splitlines()
    chosen = []
    for other in (False, True):
        for key in order:
            unit, kind = candidates[key][0], candidates[key][2].kind
            kind = ("data" if kind == "control" else "control") if other else kind
            if key not in chosen and quotas[(unit, kind)] > 0:
                quotas[(unit, kind)] -= 1
                chosen.append(key)

    # Give each line the least used operator, in list order
    used = {name: sum(row["operator"] == name for row in rows) for name, _, _, _ in operators}
    rank = {name: position for position, (name, _, _, _) in enumerate(operators)}
    number = max((int(row["id"][1:]) for row in rows), default=0)
    added = []
    for key in sorted(chosen, key=by_place):
        unit, relative, line, sites = candidates[key]
        name, new = min(sites, key=lambda site: (used[site[0]], rank[site[0]]))
        used[name] += 1
        number += 1
        added.append({"id": f"M{number:02d}", "unit": unit, "file": relative, "old": line.text, "new": new,
                      "kind": line.kind, "test": test_of(root, unit), "status": "open", "operator": name,
                      "note": ""})
        print(f"draw: {added[-1]['id']} {unit} {key} {line.kind} {name}: {new}")
    return added


def main():
    parser = argparse.ArgumentParser(description="draw mutant lines and append them to the table")
    parser.add_argument("--table", default=str(HERE / "table.tsv"))
    parser.add_argument("--root", default=str(HERE.parents[1]), help="repository root")
    parser.add_argument("--count", type=int, required=True, help="rows to add")
    parser.add_argument("--units", nargs="*", default=[], help="draw only for these units")
    args = parser.parse_args()

    header, rows = mutant_table.read(args.table)
    added = draw(pathlib.Path(args.root).resolve(), rows, args.count, args.units, read_operators())
    mutant_table.write(args.table, header, rows + added)
    print(f"draw: {len(added)} rows added, {len(rows) + len(added)} in all")


if __name__ == "__main__":
    main()
