#!/usr/bin/env python3
# =============================================================================
# apply.py : put one mutant into a copied source file
# =============================================================================
"""Usage: apply.py FILE LINE OLD NEW

Finds the line nearest LINE whose text is OLD and changes in it only the part
where NEW differs from OLD, so the line keeps its own spacing. Lines and texts
are compared with every run of white space outside a string literal taken as
one space, so a realigned line still matches. Exits 0 when the fault is in,
1 when FILE holds no such line (the line is gone) and 2 on a bad call, an
empty OLD, a NEW equal to OLD or any other error."""

import sys
import traceback

USAGE = "usage: apply.py FILE LINE OLD NEW"


def collapse(text):
    """Return text trimmed, with each white space run outside a string literal
    as one space, and for each character of that the span of text it stands
    for."""
    chars, spans = [], []
    index, quoted = 0, False
    while index < len(text):
        char = text[index]
        if char.isspace() and not quoted:
            end = index
            while end < len(text) and text[end].isspace():
                end += 1
            if chars and end < len(text):
                chars.append(" ")
                spans.append((index, end))
            index = end
            continue
        # An escape inside a literal is kept with the character after it
        step = 2 if quoted and char == "\\" and index + 1 < len(text) else 1
        if char == '"':
            quoted = not quoted
        chars.append(text[index:index + step])
        spans.append((index, index + step))
        index += step
    return chars, spans


def edit(line, old, new):
    """Return line with the span where new differs from old replaced."""
    old_chars, _ = collapse(old)
    new_chars, new_spans = collapse(new)
    line_chars, line_spans = collapse(line)
    assert line_chars == old_chars

    head = 0
    while (head < min(len(old_chars), len(new_chars))
           and old_chars[head] == new_chars[head]):
        head += 1
    tail = 0
    while (tail < min(len(old_chars), len(new_chars)) - head
           and old_chars[-1 - tail] == new_chars[-1 - tail]):
        tail += 1

    old_end = len(old_chars) - tail
    new_end = len(new_chars) - tail
    if head < len(old_chars):
        start = line_spans[head][0]
    else:
        start = line_spans[-1][1]
    stop = line_spans[old_end - 1][1] if old_end > head else start
    if new_end > head:
        inserted = new[new_spans[head][0]:new_spans[new_end - 1][1]]
    else:
        inserted = ""
    return line[:start] + inserted + line[stop:]


def main():
    if len(sys.argv) != 5 or not sys.argv[2].isdigit():
        print(USAGE, file=sys.stderr)
        return 2
    path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    if not collapse(old)[0] or collapse(old)[0] == collapse(new)[0]:
        print(f"apply.py: no fault in {old!r} to {new!r}", file=sys.stderr)
        return 2

    try:
        with open(path) as handle:
            lines = handle.read().split("\n")
    except FileNotFoundError:
        print(f"apply.py: {path} is gone", file=sys.stderr)
        return 1
    wanted = collapse(old)[0]
    hits = [i for i, text in enumerate(lines) if collapse(text)[0] == wanted]
    if not hits:
        print(f"apply.py: no line of {path} reads {old!r}", file=sys.stderr)
        return 1

    index = min(hits, key=lambda i: abs(i + 1 - line))
    changed = edit(lines[index], old, new)
    if collapse(changed)[0] != collapse(new)[0]:
        print(f"apply.py: line {index + 1} became {changed.strip()!r}, "
              f"not {new!r}", file=sys.stderr)
        return 2
    lines[index] = changed
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return 0


if __name__ == "__main__":
    # A crash must not read as exit 1, which means the line is gone
    try:
        sys.exit(main())
    except Exception:
        traceback.print_exc()
        sys.exit(2)
