#!/usr/bin/env python3
"""Applies one deliberate test bug (a row of dv/mutants/mutants.tsv) to a copy of a file.

Usage: apply_mutant.py FILE OLD NEW [CONTEXT]
OLD is a whole line without its indentation; it must be found exactly once in FILE, or once
next to the neighbour that CONTEXT gives as "prev:<line>" or "next:<line>" (blank lines not
counted). The line is replaced by NEW with the old indentation. Exit code 1 when the line is
not found exactly once or CONTEXT is malformed.
"""
import sys


def main():
    path, old, new = sys.argv[1:4]
    ctx = sys.argv[4] if len(sys.argv) > 4 else ''
    with open(path) as f:
        lines = f.read().split('\n')
    body = [i for i, line in enumerate(lines) if line.strip()]

    def neighbour(k, step):
        j = body.index(k) + step
        return lines[body[j]].strip() if 0 <= j < len(body) else None

    hits = [i for i in body if lines[i].strip() == old]
    if ctx.startswith('prev:'):
        hits = [i for i in hits if neighbour(i, -1) == ctx[5:]]
    elif ctx.startswith('next:'):
        hits = [i for i in hits if neighbour(i, 1) == ctx[5:]]
    elif ctx:
        return 1
    if len(hits) != 1:
        return 1
    i = hits[0]
    indent = lines[i][:len(lines[i]) - len(lines[i].lstrip())]
    lines[i] = indent + new
    with open(path, 'w') as f:
        f.write('\n'.join(lines))
    return 0


if __name__ == '__main__':
    sys.exit(main())
