#!/usr/bin/env python3
"""Netlist copy without physical-only cells."""

import argparse
import re
import sys
from collections import Counter

DECLARATIONS = {
    "module",
    "endmodule",
    "input",
    "output",
    "inout",
    "wire",
    "reg",
    "assign",
    "supply0",
    "supply1",
    "tri",
    "parameter",
    "localparam",
}


class NetlistError(Exception):
    pass


def tokens(text):
    """Yield (token, start, end), skipping comments, attributes and blanks."""
    pattern = re.compile(
        r"\s+|//[^\n]*|/\*.*?\*/|\(\*.*?\*\)|\\\S+|[A-Za-z_][\w$]*|[0-9][\w']*|'[\w]+|.",
        re.S,
    )
    position = 0
    while position < len(text):
        match = pattern.match(text, position)
        word = match.group(0)
        if word.startswith("/*") and not word.endswith("*/"):
            raise NetlistError("unterminated comment")
        position = match.end()
        if word.isspace() or word.startswith("//") or word.startswith("/*") or word.startswith("(*"):
            continue
        yield word, match.start(), match.end()


def statements(text):
    """Yield the tokens, start and end of each statement."""
    current = []
    start = None
    for word, begin, end in tokens(text):
        if start is None:
            start = begin
        current.append(word)
        if word == ";" or word == "endmodule":
            yield current, start, end
            current = []
            start = None
    if current:
        raise NetlistError(f"statement not ended: {' '.join(current[:4])}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("copy")
    parser.add_argument("--report", help="file for the counts of dropped cells")
    options = parser.parse_args()

    with open(options.netlist, encoding="utf-8") as handle:
        text = handle.read()

    # Find instances, and those that connect no pin
    kept = Counter()
    dropped = Counter()
    cuts = []
    try:
        for words, start, end in statements(text):
            if words[0] in DECLARATIONS or words[0].startswith("`"):
                continue
            if len(words) < 5 or words[2] != "(" or words[-1] != ";":
                raise NetlistError(f"statement not understood: {' '.join(words[:6])}")
            if words[2:] == ["(", ")", ";"]:
                dropped[words[0]] += 1
                line_start = text.rfind("\n", 0, start) + 1
                if text[line_start:start].strip() == "" and text[end:end + 1] == "\n":
                    start, end = line_start, end + 1
                cuts.append((start, end))
            else:
                kept[words[0]] += 1
    except NetlistError as error:
        print(f"strip: {options.netlist}: {error}", file=sys.stderr)
        return 1

    # Write the copy without them
    pieces = []
    position = 0
    for start, end in cuts:
        pieces.append(text[position:start])
        position = end
    pieces.append(text[position:])
    with open(options.copy, "w", encoding="utf-8") as handle:
        handle.write("".join(pieces))

    lines = [f"{cell} {count}" for cell, count in sorted(dropped.items())]
    if options.report:
        with open(options.report, "w", encoding="utf-8") as handle:
            handle.write("".join(line + "\n" for line in lines))
    total = sum(kept.values()) + sum(dropped.values())
    print(f"strip: {total} cells, {sum(kept.values())} kept, {sum(dropped.values())} dropped"
          + (f" ({', '.join(lines)})" if lines else ""))
    return 0


if __name__ == "__main__":
    sys.exit(main())
