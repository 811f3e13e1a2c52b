#!/usr/bin/env python3
"""Draw RTL lines with shuf and give each one fault from the operator list."""

import argparse
import hashlib
import os
import random
import re
import subprocess
import sys
import tempfile

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TABLE = os.path.join(REPO, "dv", "mutants", "mutants.tsv")
UNITS = ["csr", "rdma", "mesh", "rect", "cost", "dsi", "sgm", "sel", "post", "wdma", "safe", "rev"]
COLUMNS = ["id", "unit", "file", "line", "class", "operator", "old", "new", "test", "outcome", "reason"]

# Fixed operator list, in the order they are tried on a line
OPERATORS = [
    "invert_condition",
    "swap_eq_ne",
    "swap_lt_le",
    "swap_and_or",
    "swap_plus_minus",
    "drop_term",
    "constant_by_one",
    "stick_bit",
    "swap_ternary",
]

# A line is control logic when what it assigns or tests names one of these
CONTROL = re.compile(
    r"state|valid|ready|credit|count|cnt|sel|grant|fire|busy|idle|done|last|full|empty|"
    r"push|pop|stall|stop|start|launch|room|ptr|phase|take|finish|pending|outstanding|"
    r"_en\b|enable|first|left_r|beat_r|index_r|row_r|col_r|slot|req|fault|clear|go\b|abort|"
    r"err|hit|match|wait|allowed|flag|phase", re.IGNORECASE)
CONDITION_OPS = re.compile(r"&&|\|\||==|!=|<(?!=)|>|!(?!=)")

DECLARATION = re.compile(
    r"^(module|endmodule|package|endpackage|import|input|output|inout|logic|wire|reg|bit|int|"
    r"integer|longint|localparam|parameter|typedef|genvar|function|endfunction|task|endtask|"
    r"always_ff|always_comb|always_latch|always|initial|final|generate|endgenerate|for)\b|^`")
STRUCTURE = re.compile(r"^(begin|end|endcase|else|default:\s*;)\b|^[)};.]|^(end|else)\s*(begin)?$")
USER_TYPE_DECL = re.compile(r"^[A-Za-z_]\w*(::\w+)?(\s*\[[^\]]*\])*\s+[A-Za-z_]\w*(\s*\[[^\]]*\])*\s*[;,]$")
INSTANCE = re.compile(r"^[A-Za-z_]\w*\s*(#\s*\(|[A-Za-z_]\w*\s*\()")
VERIFICATION = re.compile(r"\bassert\b|\bassume\b|\bcover\b|\$past|disable iff|\$display|\$error|"
                          r"\$fatal|\$info|\$warning|^\s*[a-z]\w*\s*:\s*$")

TOKEN = re.compile(r"""
    (?P<space>\s+)
  | (?P<number>(\d+)?'[sS]?[bBdDhHoO][0-9a-fA-F_xXzZ?]+|'[01xXzZ]\b|\d[\d_]*)
  | (?P<ident>\$?[A-Za-z_][\w$]*(::[A-Za-z_]\w*)?)
  | (?P<op>===|!==|<<<|>>>|<=|>=|==|!=|&&|\|\||<<|>>|\+:|-:|::|->|'\{|'\(|[-+*/%<>!~&|^?:=(){}\[\],;.@#'])
""", re.VERBOSE)


def tokenize(text):
    tokens = []
    position = 0
    while position < len(text):
        match = TOKEN.match(text, position)
        if not match:
            return None
        if match.lastgroup != "space":
            tokens.append((match.lastgroup, match.group(), match.start(), match.end()))
        position = match.end()
    return tokens


def strip_comment(text):
    index = text.find("//")
    return text if index < 0 else text[:index]


def rtl_files(units=UNITS, exclude=()):
    files = []
    for unit in units:
        folder = os.path.join(REPO, "rtl", unit)
        for name in sorted(os.listdir(folder)):
            path = os.path.join("rtl", unit, name)
            if name.endswith(".sv") and not any(path.startswith(prefix) for prefix in exclude):
                files.append((unit, path))
    return files


def changed_lines(path, since):
    """Numbers of the lines of a file that were added or changed after a commit."""
    result = subprocess.run(["git", "diff", "-U0", "--no-color", "--no-ext-diff", since, "--", path],
                            cwd=REPO, capture_output=True, text=True, check=True)
    numbers = set()
    for match in re.finditer(r"^@@ -\S+ \+(\d+)(?:,(\d+))? @@", result.stdout, re.MULTILINE):
        first = int(match.group(1))
        count = 1 if match.group(2) is None else int(match.group(2))
        numbers.update(range(first, first + count))
    return numbers


def expression_span(code, tokens, continuation):
    """Character span of the part of a line that may be mutated, or None."""
    if not tokens:
        return None
    first = tokens[0][1]
    if first in ("if",) or (first in ("end", "else") and any(t[1] == "if" for t in tokens[:3])):
        start = next(i for i, t in enumerate(tokens) if t[1] == "if")
        if start + 1 >= len(tokens) or tokens[start + 1][1] != "(":
            return None
        depth = 0
        for index in range(start + 1, len(tokens)):
            if tokens[index][1] == "(":
                depth += 1
            elif tokens[index][1] == ")":
                depth -= 1
                if depth == 0:
                    return ("condition", tokens[start + 1][3], tokens[index][2])
        return ("condition", tokens[start + 1][3], len(code))
    if first == "return":
        return ("expression", tokens[0][3], len(code))
    if continuation:
        depth = 0
        for kind, value, begin, end in tokens:
            if value in ("(", "[", "{", "'(", "'{"):
                depth += 1
            elif value in (")", "]", "}"):
                depth -= 1
                if depth < 0:
                    return ("expression", 0, begin)
            elif value == ";" and depth == 0:
                return ("expression", 0, begin)
        return ("expression", 0, len(code))
    if first in ("case", "unique", "priority", "for", "while", "repeat", "foreach"):
        return None
    # Statement: the first assignment operator outside brackets
    depth = 0
    for index, (kind, value, begin, end) in enumerate(tokens):
        if value in ("(", "[", "{", "'(", "'{"):
            depth += 1
        elif value in (")", "]", "}"):
            depth -= 1
        elif depth == 0 and value in ("=", "<="):
            return ("expression", end, len(code))
    return None


def candidate_lines(path):
    """Lines of one file that hold a statement or condition, with their spans."""
    with open(os.path.join(REPO, path), encoding="utf-8") as handle:
        lines = handle.read().split("\n")
    result = []
    skip_depth = 0
    in_block_comment = False
    in_typedef = False
    in_instance = False
    previous_code = ""
    for number, raw in enumerate(lines, 1):
        text = raw
        if in_block_comment:
            if "*/" in text:
                text = text[text.index("*/") + 2:]
                in_block_comment = False
            else:
                continue
        if "/*" in text:
            in_block_comment = "*/" not in text[text.index("/*"):]
            text = text[:text.index("/*")]
        code = strip_comment(text).rstrip()
        stripped = code.strip()
        if stripped.startswith("`ifndef SYNTHESIS") or (skip_depth and stripped.startswith("`if")):
            skip_depth += 1
            continue
        if skip_depth:
            if stripped.startswith("`endif"):
                skip_depth -= 1
            continue
        if not stripped:
            continue
        continuation = bool(re.search(r"(&&|\|\||[&|+\-?:=(,^*]|<<|>>)$", previous_code)) and \
            not previous_code.endswith("'{")
        previous_code = stripped
        if stripped.startswith("typedef"):
            in_typedef = "{" in stripped and "}" not in stripped
            continue
        if in_typedef:
            in_typedef = "}" not in stripped
            continue
        if INSTANCE.match(stripped) and not re.match(r"^(if|assign|return|case)\b", stripped):
            in_instance = not stripped.endswith(";")
            continue
        if in_instance:
            in_instance = not stripped.endswith(");")
            continue
        if VERIFICATION.search(stripped) or USER_TYPE_DECL.match(stripped):
            continue
        if DECLARATION.match(stripped):
            continue
        if STRUCTURE.match(stripped) and not (
                re.match(r"^(end\s+else\s+if|else\s+if)\b", stripped) or continuation):
            continue
        if re.match(r"^[A-Za-z_]\w*\s*:\s*[^=]*$", stripped) and "=" not in stripped:
            continue
        tokens = tokenize(code)
        if tokens is None:
            continue
        span = expression_span(code, tokens, continuation)
        if span is None:
            continue
        result.append({"line": number, "text": raw, "span": span, "tokens": tokens})
    return result


def classify(entry):
    code = strip_comment(entry["text"])
    kind, begin, _ = entry["span"]
    if kind == "condition":
        return "control"
    target = code[:begin] if begin > 0 else ""
    if CONTROL.search(target) or CONDITION_OPS.search(code[begin:]):
        return "control"
    return "data"


def operand_end(tokens, index):
    """Index after one primary operand starting at tokens[index], or None."""
    while index < len(tokens) and tokens[index][1] in ("!", "~"):
        index += 1
    if index >= len(tokens):
        return None
    kind, value = tokens[index][0], tokens[index][1]
    if value == "(":
        index = skip_group(tokens, index, "(", ")")
    elif kind == "ident":
        index += 1
        if index < len(tokens) and tokens[index][1] == "'(":
            index = skip_group(tokens, index, "'(", ")")
        elif index < len(tokens) and tokens[index][1] == "(":
            index = skip_group(tokens, index, "(", ")")
    elif kind == "number":
        index += 1
        if index < len(tokens) and tokens[index][1] == "'(":
            index = skip_group(tokens, index, "'(", ")")
    else:
        return None
    if index is None:
        return None
    while index < len(tokens) and tokens[index][1] in ("[", "."):
        if tokens[index][1] == "[":
            index = skip_group(tokens, index, "[", "]")
            if index is None:
                return None
        else:
            index += 2
    return index


def skip_group(tokens, index, opening, closing):
    depth = 0
    while index < len(tokens):
        value = tokens[index][1]
        if value in (opening, "(", "'(") and (value == opening or opening in ("(", "'(")):
            depth += 1
        elif value == closing:
            depth -= 1
            if depth == 0:
                return index + 1
        index += 1
    return None


def bracket_depths(tokens, code):
    """Nonzero for tokens inside an index or a replication count."""
    counts = [match.span(1) for match in re.finditer(r"\{\s*(\([^{}]*\)|\w+)\s*\{", code)]
    depths = []
    depth = 0
    for _, value, start, _ in tokens:
        if value == "]":
            depth -= 1
        inside = any(first <= start < last for first, last in counts)
        depths.append(depth + (1 if inside else 0))
        if value == "[":
            depth += 1
    return depths


def is_binary(tokens, index):
    if index == 0:
        return False
    kind, value = tokens[index - 1][0], tokens[index - 1][1]
    return kind in ("ident", "number") or value in (")", "]", "}")


def faults(code, entry):
    """Every (operator, new text) that applies to the expression span of a line."""
    kind, begin, end = entry["span"]
    tokens = [t for t in entry["tokens"] if t[2] >= begin and t[3] <= end]
    depths = bracket_depths(tokens, code)
    found = []

    def replaced(start, stop, text):
        return code[:start] + text + code[stop:]

    if kind == "condition" and tokens:
        found.append(("invert_condition",
                      replaced(tokens[0][2], tokens[-1][3], "!(" + code[tokens[0][2]:tokens[-1][3]] + ")")))
    pairs = {"==": "!=", "!=": "==", "<": "<=", "<=": "<", ">": ">=", ">=": ">",
             "&&": "||", "||": "&&", "&": "|", "|": "&", "+": "-", "-": "+"}
    groups = {"==": "swap_eq_ne", "!=": "swap_eq_ne", "<": "swap_lt_le", "<=": "swap_lt_le",
              ">": "swap_lt_le", ">=": "swap_lt_le", "&&": "swap_and_or", "||": "swap_and_or",
              "&": "swap_and_or", "|": "swap_and_or", "+": "swap_plus_minus", "-": "swap_plus_minus"}
    for index, (token_kind, value, start, stop) in enumerate(tokens):
        if token_kind != "op" or value not in pairs or depths[index] > 0:
            continue
        if value in ("&", "|", "+", "-") and not is_binary(tokens, index):
            continue
        if value in ("+", "-") and index + 1 < len(tokens) and tokens[index + 1][1] == ":":
            continue
        found.append((groups[value], replaced(start, stop, pairs[value])))

    # Drop the operand right of a logic operator
    for index, (token_kind, value, start, stop) in enumerate(tokens):
        if value not in ("&&", "||", "&", "|") or depths[index] > 0 or not is_binary(tokens, index):
            continue
        after = operand_end(tokens, index + 1)
        if after is None:
            continue
        follow = tokens[after][1] if after < len(tokens) else None
        if follow not in (None, ")", ";", ",", "&&", "||", "?", ":", value):
            continue
        if value in ("&", "|") and follow in ("&", "|") and follow != value:
            continue
        stop_char = tokens[after - 1][3]
        found.append(("drop_term", replaced(start - (1 if code[start - 1] == " " else 0), stop_char, "")))

    # Constants by one, outside brackets and cast widths
    for index, (token_kind, value, start, stop) in enumerate(tokens):
        if token_kind != "number" or depths[index] > 0:
            continue
        if index + 1 < len(tokens) and tokens[index + 1][1] == "'(":
            continue
        if value in ("'0", "'1"):
            found.append(("stick_bit", replaced(start, stop, "'1" if value == "'0" else "'0")))
            continue
        new = constant_by_one(value)
        if new is not None:
            found.append(("constant_by_one", replaced(start, stop, new)))

    # One-bit operands of logic operators stuck at a value
    for index, (token_kind, value, start, stop) in enumerate(tokens):
        if token_kind != "ident" or depths[index] > 0:
            continue
        before = tokens[index - 1][1] if index > 0 else None
        after = operand_end(tokens, index)
        if after is None:
            continue
        follow = tokens[after][1] if after < len(tokens) else None
        logic_near = before in ("&&", "||", "!") or follow in ("&&", "||")
        whole = kind == "condition" and index == 0 and after == len(tokens)
        if not (logic_near or whole):
            continue
        for bit in ("1'b0", "1'b1"):
            found.append(("stick_bit", replaced(start, tokens[after - 1][3], bit)))

    # Ternary branches swapped
    for index, (token_kind, value, start, stop) in enumerate(tokens):
        if value != "?" or depths[index] > 0:
            continue
        depth = 0
        colon = None
        finish = None
        nested = 0
        for probe in range(index + 1, len(tokens)):
            probe_value = tokens[probe][1]
            if probe_value in ("(", "[", "{", "'(", "'{"):
                depth += 1
            elif probe_value in (")", "]", "}"):
                depth -= 1
                if depth < 0:
                    finish = probe
                    break
            elif depth == 0 and probe_value == "?":
                nested += 1
            elif depth == 0 and probe_value == ":":
                if nested:
                    nested -= 1
                elif colon is None:
                    colon = probe
            elif depth == 0 and probe_value in (";", ","):
                finish = probe
                break
        if colon is None or finish is None:
            continue
        true_text = code[tokens[index + 1][2]:tokens[colon - 1][3]]
        false_text = code[tokens[colon + 1][2]:tokens[finish - 1][3]]
        if true_text == false_text:
            continue
        found.append(("swap_ternary",
                      code[:tokens[index + 1][2]] + false_text + " : " + true_text + code[tokens[finish - 1][3]:]))
    return [(operator, new) for operator, new in found if new.strip() != code.strip()]


def constant_by_one(value):
    match = re.fullmatch(r"(\d+)?'([sS]?)([bBdDhH])([0-9a-fA-F_]+)", value)
    if match:
        width, signed, base, digits = match.groups()
        radix = {"b": 2, "d": 10, "h": 16}[base.lower()]
        number = int(digits.replace("_", ""), radix)
        limit = (1 << int(width)) if width else None
        changed = number + 1 if (limit is None or number + 1 < limit) else number - 1
        if changed < 0:
            return None
        text = {2: format(changed, "b"), 10: str(changed), 16: format(changed, "X")}[radix]
        if radix == 2 and width:
            text = text.zfill(int(width))
        return f"{width or ''}'{signed}{base}{text}"
    if re.fullmatch(r"\d[\d_]*", value):
        return str(int(value.replace("_", "")) + 1)
    return None


def candidates(exclude, units=UNITS, skip_files=(), since=None):
    pool = {"control": [], "data": []}
    for unit, path in rtl_files(units, skip_files):
        recent = changed_lines(path, since) if since else None
        for entry in candidate_lines(path):
            code = strip_comment(entry["text"]).rstrip()
            if (path, entry["text"].strip()) in exclude:
                continue
            if recent is not None and entry["line"] not in recent:
                continue
            if not faults(code, entry):
                continue
            pool[classify(entry)].append(f"{path}:{entry['line']}")
    return pool


def seeded_bytes(seed):
    stream = hashlib.shake_256(f"chinook-mutants-{seed}".encode()).digest(1 << 16)
    handle = tempfile.NamedTemporaryFile(delete=False)
    handle.write(stream)
    handle.close()
    return handle.name


def shuf(items, count, seed):
    source = seeded_bytes(seed)
    try:
        result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                                input="\n".join(items) + "\n", capture_output=True, text=True,
                                check=True)
    finally:
        os.unlink(source)
    return [line for line in result.stdout.splitlines() if line]


def default_test(path):
    with open(os.path.join(REPO, "dv", "mutants", "default_tests.txt"), encoding="utf-8") as handle:
        for line in handle:
            fields = line.split()
            if len(fields) == 2 and not line.startswith("#") and path.startswith(fields[0]):
                return fields[1]
    return "-"


def read_table(path):
    rows = []
    header = []
    if not os.path.exists(path):
        return header, rows
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            line = line.rstrip("\n")
            if line.startswith("#"):
                header.append(line)
                continue
            if not line.strip():
                continue
            fields = line.split("\t")
            if fields == COLUMNS:
                continue
            rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return header, rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--control", type=int, default=15)
    parser.add_argument("--data", type=int, default=15)
    parser.add_argument("--table", default=TABLE)
    parser.add_argument("--top-up", action="store_true",
                        help="append rows to an existing table instead of starting one")
    parser.add_argument("--units", nargs="+", default=UNITS, help="folders under rtl to draw from")
    parser.add_argument("--since", help="draw only from lines added or changed after this commit")
    parser.add_argument("--exclude", action="append", default=[],
                        help="leave out files whose path starts with this, may be repeated")
    args = parser.parse_args()

    header, rows = read_table(args.table)
    if rows and not args.top_up:
        raise SystemExit(f"{args.table} already has rows; later draws only add rows (--top-up)")
    if args.top_up and not rows:
        raise SystemExit(f"{args.table} has no rows to add to")
    exclude = {(row["file"], row["old"].strip()) for row in rows}
    if args.since:
        args.since = subprocess.run(["git", "rev-parse", "--verify", args.since + "^{commit}"],
                                    cwd=REPO, capture_output=True, text=True,
                                    check=True).stdout.strip()
    pool = candidates(exclude, args.units, args.exclude, args.since)

    chosen = []
    for kind, count in (("control", args.control), ("data", args.data)):
        for item in shuf(pool[kind], count, f"{args.seed}-{kind}"):
            chosen.append((kind, item))

    next_id = max((int(row["id"]) for row in rows), default=0) + 1
    lines_cache = {}
    new_rows = []
    for kind, item in chosen:
        path, number = item.rsplit(":", 1)
        number = int(number)
        if path not in lines_cache:
            lines_cache[path] = {entry["line"]: entry for entry in candidate_lines(path)}
        entry = lines_cache[path][number]
        code = strip_comment(entry["text"]).rstrip()
        options = faults(code, entry)
        rank = {name: place for place, name in enumerate(OPERATORS)}
        options.sort(key=lambda option: rank[option[0]])
        operator, new = random.Random(f"{args.seed}:{path}:{number}").choice(options)
        new_rows.append({
            "id": str(next_id), "unit": path.split("/")[1], "file": path, "line": str(number),
            "class": kind, "operator": operator, "old": entry["text"].strip(),
            "new": new.strip(), "test": default_test(path), "outcome": "", "reason": "",
        })
        next_id += 1

    with open(args.table, "a" if rows else "w", encoding="utf-8") as handle:
        if not rows:
            handle.write("# Deliberate test bugs, each applied only to a copy of the tree by "
                         "dv/mutants/run.py.\n")
            handle.write("# Rows are drawn by dv/mutants/draw.py. The test column is then set "
                         "per row, and an outcome of waived or equivalent needs a reason.\n")
            handle.write("\t".join(COLUMNS) + "\n")
        scope = ""
        if args.units != UNITS:
            scope += f", units {' '.join(args.units)}"
        if args.since:
            scope += f", lines changed after {args.since[:12]}"
        if args.exclude:
            scope += f", without {' '.join(args.exclude)}"
        handle.write(f"# draw seed {args.seed}: {args.control} control and {args.data} data lines, "
                     f"{len(pool['control'])} and {len(pool['data'])} candidates{scope}\n")
        for row in new_rows:
            handle.write("\t".join(row[column] for column in COLUMNS) + "\n")
    for row in new_rows:
        print(f"{row['id']:>3} {row['file']}:{row['line']} [{row['operator']}] "
              f"{row['old']}  ->  {row['new']}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
