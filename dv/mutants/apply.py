#!/usr/bin/env python3
# =============================================================================
# apply.py : put one mutant into a copied source file
# =============================================================================
"""Usage: apply.py FILE LINE OLD NEW. Replaces the occurrence of OLD nearest
LINE (a whole trimmed line) and exits 1 when the line is gone."""

import sys


def main():
    path, line, old, new = sys.argv[1], int(sys.argv[2]), sys.argv[3], sys.argv[4]
    with open(path) as handle:
        lines = handle.read().split("\n")
    hits = [i for i, text in enumerate(lines) if text.strip() == old]
    if not hits:
        sys.exit(1)
    index = min(hits, key=lambda i: abs(i + 1 - line))
    lines[index] = lines[index].replace(old, new, 1)
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


if __name__ == "__main__":
    main()
