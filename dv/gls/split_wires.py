#!/usr/bin/env python3
"""Copy a netlist with its wide internal wires split into one wire per bit.

Icarus links every cell pin that drives one bit of a vector wire as a part
select, and folding those selects takes time in the square of the wire's
width. The lane windows of cnk_dsi hold wires of 23,808 bits, whose build did
not end in an hour. Each bit of such a wire becomes an escaped scalar
(\\name[5] ) with the same connections, so the logic is unchanged. Ports keep
their vectors, and a wire that is used other than bit by bit stays whole.
"""

import argparse
import re
import sys

DECLARATION = re.compile(
    r"^[ \t]*wire[ \t]*\[(\d+):(\d+)\][ \t]*(\\\S+|[A-Za-z_][\w$]*)[ \t]*;[ \t]*\n", re.M)


def uses_pattern(names):
    """Every use of the named wires, with the bit when it is a single-bit select.

    Escaped names end in a space, so their select follows after one."""
    escaped = sorted((name for name in names if name.startswith("\\")), key=len, reverse=True)
    plain = sorted((name for name in names if not name.startswith("\\")), key=len, reverse=True)
    branches = []
    if escaped:
        branches.append(r"(?P<escaped>" + "|".join(map(re.escape, escaped)) +
                        r")(?=[\s,;)}])(?: \[(?P<escaped_bit>\d+)\])?")
    if plain:
        branches.append(r"(?<![\w$\\.])(?P<plain>" + "|".join(map(re.escape, plain)) +
                        r")(?![\w$])(?:\[(?P<plain_bit>\d+)\])?")
    return re.compile("|".join(branches))


def use_of(match):
    groups = match.groupdict()
    if groups.get("escaped") is not None:
        return groups["escaped"], groups["escaped_bit"]
    return groups["plain"], groups["plain_bit"]


def bit_name(name, bit):
    base = name[1:] if name.startswith("\\") else name
    return f"\\{base}[{bit}] "


def split(text, min_width):
    declared = {}
    for match in DECLARATION.finditer(text):
        high, low, name = int(match.group(1)), int(match.group(2)), match.group(3)
        if high - low + 1 >= min_width:
            declared.setdefault(name, []).append((low, high))
    wires = {name: spans[0] for name, spans in declared.items() if len(spans) == 1}
    if not wires:
        return text, []

    # Keep a wire whole when some use of it other than its declaration is not
    # a single bit
    uses = uses_pattern(wires)
    whole_uses = dict.fromkeys(wires, 0)
    for match in uses.finditer(text):
        name, bit = use_of(match)
        if bit is None:
            whole_uses[name] += 1
    split_names = sorted(name for name, count in whole_uses.items() if count == 1)
    if not split_names:
        return text, []

    def declare(match):
        name = match.group(3)
        if name not in split_names:
            return match.group(0)
        low, high = wires[name]
        return "".join(f" wire {bit_name(name, bit)};\n" for bit in range(low, high + 1))

    def rename(match):
        name, bit = use_of(match)
        if bit is None:
            return match.group(0)
        low, high = wires[name]
        if not low <= int(bit) <= high:
            raise ValueError(f"{name} [{bit}] is outside [{high}:{low}]")
        return bit_name(name, bit)

    text = DECLARATION.sub(declare, text)
    text = uses_pattern(split_names).sub(rename, text)
    return text, split_names


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("netlist")
    parser.add_argument("out")
    parser.add_argument("--min-width", type=int, default=256)
    args = parser.parse_args()
    with open(args.netlist, encoding="utf-8") as handle:
        text = handle.read()
    try:
        text, names = split(text, args.min_width)
    except ValueError as error:
        print(f"split_wires: {args.netlist}: {error}", file=sys.stderr)
        return 1
    with open(args.out, "w", encoding="utf-8") as handle:
        handle.write(text)
    print(f"split_wires: {args.netlist}: {len(names)} wires of at least {args.min_width} bits split")
    return 0


if __name__ == "__main__":
    sys.exit(main())
