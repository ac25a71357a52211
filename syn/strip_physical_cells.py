#!/usr/bin/env python3
"""Netlist copy without physical-only cells."""

import argparse
import gzip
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


def def_masters(path):
    """Count the components of a DEF file by master."""
    masters = Counter()
    inside = False
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.split()
            if words[:1] == ["COMPONENTS"]:
                inside = True
            elif words[:2] == ["END", "COMPONENTS"]:
                return masters
            elif inside and words[:1] == ["-"]:
                masters[words[2]] += 1
    raise NetlistError(f"{path}: no complete COMPONENTS section")


def liberty_cells(paths):
    """Names of the cells of Liberty files, plain or gzipped."""
    names = set()
    for path in paths:
        opener = gzip.open if path.endswith(".gz") else open
        with opener(path, "rt", encoding="utf-8") as handle:
            names.update(re.findall(r"^\s*cell\s*\(\s*\"?([\w$]+)\"?\s*\)", handle.read(), re.M))
    return names


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("netlist")
    parser.add_argument("copy")
    parser.add_argument("--report", help="file for the counts of dropped cells")
    parser.add_argument("--def", dest="def_file", help="placed design to hold the netlist against")
    parser.add_argument("--liberty", nargs="+", default=[], help="cells with a function")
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
            named = all(re.fullmatch(r"[A-Za-z_][\w$]*|\\\S+", word) for word in words[:2])
            if not named or len(words) < 5 or words[2] != "(" or words[-1] != ";":
                raise NetlistError(f"statement not understood: {' '.join(words[:6])}")
            if words[2:] == ["(", ")", ";"]:
                dropped[words[0]] += 1
                line_start = text.rfind("\n", 0, start) + 1
                if text[line_start:start].strip() == "" and text[end:end + 1] == "\n":
                    start, end = line_start, end + 1
                cuts.append((start, end))
            else:
                kept[words[0]] += 1

        # Check that the netlist holds every cell of the layout with a function
        left_out = Counter()
        if options.def_file:
            functional = liberty_cells(options.liberty)
            if not functional:
                raise NetlistError("no Liberty cells to tell functional cells apart")
            written = kept + dropped
            placed = def_masters(options.def_file)
            for master in sorted(set(placed) | set(written)):
                if master not in written and master not in functional:
                    left_out[master] = placed[master]
                elif written[master] != placed[master]:
                    raise NetlistError(f"{placed[master]} {master} in the layout, {written[master]} in the netlist")
    except (NetlistError, OSError) as error:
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
    if options.def_file:
        print(f"strip: {sum(left_out.values())} cells of the layout without a function are not in the"
              f" netlist ({', '.join(f'{cell} {count}' for cell, count in sorted(left_out.items()))})")
    return 0


if __name__ == "__main__":
    sys.exit(main())
