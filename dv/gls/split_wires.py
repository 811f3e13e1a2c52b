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


def reference_pattern(name):
    """A use of the wire: escaped names end in a space before the select."""
    if name.startswith("\\"):
        return re.escape(name) + r"(?=[\s,;)}])"
    return r"(?<![\w$\\.])" + re.escape(name) + r"(?![\w$])"


def select_pattern(name):
    if name.startswith("\\"):
        return re.escape(name) + r" \[(\d+)\]"
    return r"(?<![\w$\\.])" + re.escape(name) + r"\[(\d+)\]"


def bit_name(name, bit):
    base = name[1:] if name.startswith("\\") else name
    return f"\\{base}[{bit}] "


def split(text, min_width):
    declared = {}
    for match in DECLARATION.finditer(text):
        high, low, name = int(match.group(1)), int(match.group(2)), match.group(3)
        if high - low + 1 >= min_width and high >= low:
            declared.setdefault(name, []).append((low, high))
    wires = {name: spans[0] for name, spans in declared.items() if len(spans) == 1}

    # Keep a wire whole when some use of it is not a single bit
    split_names = []
    for name in sorted(wires):
        uses = len(re.findall(reference_pattern(name), text))
        selects = len(re.findall(select_pattern(name), text))
        if uses == selects + 1:
            split_names.append(name)
    if not split_names:
        return text, []

    def declare(match):
        name = match.group(3)
        if name not in split_names:
            return match.group(0)
        low, high = wires[name]
        return "".join(f" wire {bit_name(name, bit)};\n" for bit in range(low, high + 1))

    text = DECLARATION.sub(declare, text)
    for name in split_names:
        low, high = wires[name]

        def rename(match, name=name, low=low, high=high):
            bit = int(match.group(1))
            if not low <= bit <= high:
                raise ValueError(f"{name} [{bit}] is outside [{high}:{low}]")
            return bit_name(name, bit)

        text = re.sub(select_pattern(name), rename, text)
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
