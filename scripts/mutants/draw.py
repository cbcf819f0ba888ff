#!/usr/bin/env python3
import argparse
import glob
import hashlib
import os
import re
import subprocess
import sys
import tempfile

TABLE = "dv/mutants/mutants.tsv"
UNITS = "dv/mutants/units.tsv"
COLUMNS = ["id", "unit", "file", "line", "old", "new", "operator", "class", "test", "seed"]
NOTE = [
    "# Deliberate test bugs. Each row is a one-line fault that is planted only in a copy of",
    "# the RTL under build/mutants/<id>/ and must make the named test fail. Rows are only",
    "# appended, and a row is removed only when its mutant does not build or its line is gone.",
]

OPERATORS = [
    "invert-condition",
    "drop-not",
    "swap-eq",
    "swap-and-or",
    "swap-bitwise",
    "relational-bound",
    "const-off-by-one",
    "bit-index",
    "swap-mux",
    "tie-enable",
    "drop-term",
]

CONTROL_WORDS = set(
    "valid ready enable en we state grant stall stalled busy pending empty hit miss fire push pop "
    "advance allow may block blocked ack done last start load retry error err outdated stale accept "
    "issue available room conflict found below ok go take taken bypass forward match select "
    "selected bump write read init alloc free primed open held wait window arvalid arready awvalid "
    "awready wvalid wready bvalid bready rvalid rready".split())
DATA_WORDS = set(
    "id idx line data addr set tag tags way word words slot half lanes ctx version row ptr payload "
    "packet quad mask count sum hits misses level desc entry list node value rdata wdata strb".split())
BOOLEAN = re.compile(r"&&|\|\||(?<![=!<>])(==|!=)(?!=)| (<|<=|>|>=) |^\s*!|^\s*1'b[01]\s*;")
ENABLE_NAME = re.compile(
    r"valid|ready|enable|_en$|^en_|push|pop|fire|advance|_we$|start|load|clear|grant|go$|go_|"
    r"take|alloc|write_en|read_en")
SKIP_START = re.compile(
    r"^(module|endmodule|input|output|inout|parameter|localparam|reg\b|integer|genvar|"
    r"generate|endgenerate|always|initial|function|endfunction|for\b|for\(|case|casez|endcase|"
    r"`|\.|\$|\)|begin|end\b|else\s+begin|default\s*:\s*begin)")
STATEMENT_END = re.compile(
    r"(;|\bbegin(\s*:\s*\w+)?|\bend(\s*:\s*\w+)?|\bendcase|\belse|\bgenerate|\bendgenerate|"
    r"^always\b.*|^case[z]?\s*\(.*\))$")
CASE_ITEM = re.compile(r"^((?:`?\w+|\d*'[bdh][0-9a-fA-F_]+)(?:\s*,\s*(?:`?\w+|\d*'[bdh][0-9a-fA-F_]+))*)\s*:(?!:)\s*")
SIZED = re.compile(r"(\d+)'([bdh])([0-9a-fA-F_]+)")
BARE = re.compile(r"(?<![\w'`$.])\d+(?![\w'])")


def strip_comments(text, in_block):
    out = ""
    i = 0
    while i < len(text):
        if in_block:
            end = text.find("*/", i)
            if end < 0:
                return out, True
            i = end + 2
            in_block = False
        elif text.startswith("//", i):
            break
        elif text.startswith("/*", i):
            in_block = True
            i += 2
        else:
            out += text[i]
            i += 1
    return out.rstrip(), in_block


def depths(text):
    """depth of (), {} and [] nesting before each character"""
    level = 0
    square = 0
    result = []
    for char in text:
        if char in ")}]":
            level -= 1
            if char == "]":
                square -= 1
        result.append((level, square))
        if char in "({[":
            level += 1
            if char == "[":
                square += 1
    return result


def matching(text, start):
    level = 0
    for i in range(start, len(text)):
        if text[i] in "({[":
            level += 1
        elif text[i] in ")}]":
            level -= 1
            if level == 0:
                return i
    return -1


def operand_end(text, start):
    i = start
    while i < len(text) and text[i] == " ":
        i += 1
    if i < len(text) and text[i] in "({":
        end = matching(text, i)
        return end + 1 if end > 0 else -1
    match = re.match(r"[~!]?[\w`'$.]+", text[i:])
    if not match:
        return -1
    i += match.end()
    while i < len(text) and text[i] == "[":
        end = matching(text, i)
        if end < 0:
            return -1
        i = end + 1
    return i


def in_count(text, at):
    """true inside the parenthesized count of a replication such as {(N - 1) {1'b0}}"""
    level = 0
    for i in range(at - 1, -1, -1):
        if text[i] in ")]}":
            level += 1
        elif text[i] in "([{":
            if level == 0:
                if text[i] == "(" and text[:i].rstrip().endswith("{"):
                    return True
                if text[i] == "{" and text[:i].rstrip().endswith("{"):
                    return True
                return False
            level -= 1
    return False


def first_outside_select(pattern, text, start):
    marks = depths(text)
    for match in re.finditer(pattern, text[start:]):
        at = start + match.start()
        if marks[at][1] == 0 and not in_count(text, at):
            return at, start + match.end(), match
    return -1, -1, None


def assignment_split(text):
    marks = depths(text)
    for i, char in enumerate(text):
        if marks[i][0] != 0:
            continue
        if text.startswith("<=", i):
            return i + 2
        if char == "=" and text[i - 1] not in "=!<>" and not text.startswith("==", i):
            return i + 1
    return -1


def lhs_name(text):
    match = re.match(r"\s*(?:assign\s+|wire\s+(?:\[[^\]]*\]\s*)?)?\{?\s*(\w+)", text)
    return match.group(1) if match else ""


def mutate(operator, text, region, kind, name):
    """the mutated line, or None where the operator does not apply"""
    head, body = text[:region], text[region:]
    if operator == "invert-condition":
        if kind != "condition":
            return None
        open_at = text.find("(", text.find("if"))
        close_at = matching(text, open_at)
        if close_at < 0:
            return None
        return text[:open_at + 1] + "!(" + text[open_at + 1:close_at] + ")" + text[close_at:]
    if operator == "drop-not":
        match = re.search(r"[!~](?![=&|^])", body)
        return head + body[:match.start()] + body[match.end():] if match else None
    if operator == "swap-eq":
        match = re.search(r"(?<![=!])(==|!=)(?!=)", body)
        if not match:
            return None
        swapped = "!=" if match.group(1) == "==" else "=="
        return head + body[:match.start()] + swapped + body[match.end():]
    if operator == "swap-and-or":
        match = re.search(r"&&|\|\|", body)
        if not match:
            return None
        swapped = "||" if match.group(0) == "&&" else "&&"
        return head + body[:match.start()] + swapped + body[match.end():]
    if operator == "swap-bitwise":
        match = re.search(r"(?<=[\w)\]}]) ([&|]) (?=[\w(~!{`])", body)
        if not match:
            return None
        swapped = " | " if match.group(1) == "&" else " & "
        return head + body[:match.start()] + swapped + body[match.end():]
    if operator == "relational-bound":
        match = re.search(r" (<=|>=|<|>) ", body)
        if not match:
            return None
        swapped = {"<": "<=", "<=": "<", ">": ">=", ">=": ">"}[match.group(1)]
        return head + body[:match.start()] + " " + swapped + " " + body[match.end():]
    if operator == "const-off-by-one":
        at, end, match = first_outside_select(SIZED.pattern, text, region)
        if match:
            width, base, digits = int(match.group(1)), match.group(2), match.group(3).replace("_", "")
            value = (int(digits, {"b": 2, "d": 10, "h": 16}[base]) + 1) % (1 << width)
            if base == "b":
                literal = format(value, "0%db" % len(digits))
            elif base == "h":
                literal = format(value, "0%dx" % len(digits))
            else:
                literal = str(value)
            return text[:at] + "%d'%s%s" % (width, base, literal) + text[end:]
        at, end, match = first_outside_select(BARE.pattern, text, region)
        if match:
            return text[:at] + str(int(match.group(0)) + 1) + text[end:]
        return None
    if operator == "bit-index":
        match = re.search(r"\[(\d+)\]", body)
        if not match:
            return None
        index = int(match.group(1))
        index = index - 1 if index > 0 else index + 1
        return head + body[:match.start()] + "[%d]" % index + body[match.end():]
    if operator == "swap-mux":
        if body.count("?") != 1:
            return None
        marks = depths(body)
        ask = body.index("?")
        level = marks[ask][0]
        colon = next((i for i in range(ask + 1, len(body))
                      if body[i] == ":" and marks[i][0] == level and body[i - 1] not in "+-"), -1)
        if colon < 0:
            return None
        end = next((i for i in range(colon + 1, len(body))
                    if marks[i][0] < level or (marks[i][0] == level and body[i] in ";,")), -1)
        if end < 0:
            return None
        first, second = body[ask + 1:colon].strip(), body[colon + 1:end].strip()
        if not first or not second or first == second:
            return None
        return head + body[:ask + 1] + " " + second + " : " + first + body[end:]
    if operator == "tie-enable":
        if not ENABLE_NAME.search(name):
            return None
        inactive = "1'b1" if name.endswith("_n") else "1'b0"
        if kind == "condition":
            match = re.match(r"(\s*(?:end\s+)?(?:else\s+)?if\s*\()\s*([\w.]+(?:\[[^\]]*\])?)\s*(\).*)", text)
            return match.group(1) + inactive + match.group(3) if match else None
        if kind != "assignment" or not body.rstrip().endswith(";"):
            return None
        value = body.strip().rstrip(";").strip()
        if SIZED.fullmatch(value) or re.fullmatch(r"\{\w+\{1'b[01]\}\}", value):
            return None
        return head + " " + inactive + ";"
    if operator == "drop-term":
        marks = depths(body)
        for match in re.finditer(r" ([+^-]) (?![:])", body):
            if marks[match.start()][1] != 0 or in_count(body, match.start()):
                continue
            end = operand_end(body, match.end())
            if end > 0:
                return head + body[:match.start()] + body[end:]
        return None
    raise ValueError(operator)


def candidates(path):
    """eligible lines of one file as (number, text, region, kind, class)"""
    result = []
    in_block = False
    in_header = False
    case_depth = 0
    depth = 0
    reset_depth = None
    statement = None
    with open(path) as handle:
        lines = handle.read().split("\n")
    for number, raw in enumerate(lines, 1):
        code, in_block = strip_comments(raw, in_block)
        stripped = code.strip()
        if not stripped or not raw.startswith(code):
            continue
        if stripped.startswith("module"):
            in_header = True
        if in_header:
            if stripped == ");":
                in_header = False
            continue
        opens = len(re.findall(r"\bbegin\b", stripped))
        closes = len(re.findall(r"\bend\b", stripped))
        if reset_depth is not None and depth - closes <= reset_depth:
            reset_depth = None
        if reset_depth is None and re.match(r"^(end\s+)?(else\s+)?if\s*\(.*rst_n", stripped):
            reset_depth = depth - closes
        depth += opens - closes
        if reset_depth is not None:
            continue
        if re.match(r"^case[z]?\s*\(", stripped):
            case_depth += 1
        if stripped == "endcase":
            case_depth -= 1

        continuation = statement is not None
        kind = None
        region = 0
        if continuation:
            kind, name = statement
            kind = "continuation-" + kind
        elif re.match(r"^(end\s+)?(else\s+)?if\s*\(", stripped):
            kind, name = "condition", ""
            region = code.find("(", code.find("if"))
            inner = code[region + 1:matching(code, region)] if matching(code, region) > 0 else ""
            name = inner.strip()
            if re.fullmatch(r"[A-Z0-9_`\s()<>=!&|+*-]+", inner or "x"):
                kind = None
        elif case_depth > 0 and CASE_ITEM.match(stripped) and not stripped.startswith("default"):
            item = CASE_ITEM.match(stripped)
            rest = stripped[item.end():]
            if rest and rest not in ("begin", ";"):
                split = assignment_split(rest)
                kind, name = "assignment", lhs_name(rest)
                region = code.index(rest) + split if split > 0 else -1
                if region < 0:
                    kind = None
        elif stripped.startswith("default"):
            rest = re.sub(r"^default\s*:\s*", "", stripped)
            split = assignment_split(rest) if rest not in ("", "begin", ";") else -1
            if split > 0:
                kind, name, region = "assignment", lhs_name(rest), code.index(rest) + split
        elif not SKIP_START.match(stripped) or re.match(r"^wire\b.*=", stripped):
            if stripped.startswith("wire") and "=" not in stripped:
                kind = None
            else:
                split = assignment_split(code)
                if split > 0:
                    kind, name, region = "assignment", lhs_name(code), split

        if STATEMENT_END.search(stripped):
            statement = None
        elif not continuation and kind:
            statement = (kind, name)
        elif not continuation:
            statement = ("other", "")

        if not kind or kind == "continuation-other":
            continue
        base = kind.replace("continuation-", "")
        if base == "condition":
            category = "control"
        else:
            boolean = "?" not in code and BOOLEAN.search(code[region:])
            category = "control" if boolean else "data"
            parts = re.sub(r"(_reg|_next|\d+)$", "", name).split("_")
            if parts[-1] in DATA_WORDS:
                category = "data"
            elif CONTROL_WORDS.intersection(parts):
                category = "control"
        if continuation:
            region = 0
        usable = [op for op in OPERATORS if mutate(op, code, region, kind, name) not in (None, code)]
        if usable:
            result.append((number, raw, region, kind, name, category, usable))
    return result


def random_source(seed, salt):
    handle = tempfile.NamedTemporaryFile(delete=False)
    for counter in range(2048):
        handle.write(hashlib.sha256(("%s:%s:%d" % (seed, salt, counter)).encode()).digest())
    handle.close()
    return handle.name


def shuffled(items, seed, salt):
    source = random_source(seed, salt)
    try:
        output = subprocess.run(["shuf", "--random-source=" + source], input="\n".join(items) + "\n",
                                capture_output=True, text=True, check=True).stdout
    finally:
        os.unlink(source)
    return output.split("\n")[:-1]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", required=True)
    parser.add_argument("--count", type=int, default=3)
    parser.add_argument("--list", action="store_true")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    units = {}
    with open(UNITS) as handle:
        for row in handle:
            if row.strip() and not row.startswith("#"):
                unit, test, patterns = row.rstrip("\n").split("\t")
                units[unit] = (test, patterns.split())

    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = [line.rstrip("\n").split("\t") for line in handle
                    if line.strip() and not line.startswith("#") and not line.startswith("id\t")]
    taken = {(row[2], row[3]) for row in rows}
    tally = {"control": sum(row[7] == "control" for row in rows),
             "data": sum(row[7] == "data" for row in rows)}
    next_id = max([int(row[0][1:]) for row in rows] + [0]) + 1

    added = []
    for unit in args.units:
        test, patterns = units[unit]
        files = sorted({path for pattern in patterns for path in glob.glob(pattern)})
        pool = {}
        for path in files:
            for number, raw, region, kind, name, category, usable in candidates(path):
                pool["%s:%d" % (path, number)] = (path, number, raw, region, kind, name, category, usable)
        if args.list:
            for key, entry in pool.items():
                print("%s\t%s\t%s\t%s" % (key, entry[6], ",".join(entry[7]), entry[2].strip()))
            continue

        order = shuffled(sorted(pool), args.seed, unit)
        for _ in range(args.count):
            wanted = "control" if tally["control"] <= tally["data"] else "data"
            key = next((key for key in order
                        if pool[key][6] == wanted and (pool[key][0], str(pool[key][1])) not in taken), None)
            if key is None:
                sys.exit("%s: no %s line left to draw" % (unit, wanted))
            path, number, raw, region, kind, name, category, usable = pool[key]
            identifier = "M%02d" % next_id
            operator = shuffled(usable, args.seed, identifier)[0]
            code = strip_comments(raw, False)[0]
            new = mutate(operator, code, region, kind, name) + raw[len(code):]
            row = [identifier, unit, path, str(number), raw.strip(), new.strip(), operator, category, test,
                   args.seed]
            added.append(row)
            taken.add((path, str(number)))
            tally[category] += 1
            next_id += 1

    if args.list:
        return
    fresh = not os.path.exists(TABLE)
    with open(TABLE, "a") as handle:
        if fresh:
            handle.write("\n".join(NOTE) + "\n" + "\t".join(COLUMNS) + "\n")
        for row in added:
            handle.write("\t".join(row) + "\n")
    for row in added:
        print("\t".join(row))


if __name__ == "__main__":
    main()
