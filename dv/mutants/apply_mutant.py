#!/usr/bin/env python3
"""Applies one deliberate test bug (a row of dv/mutants/mutants.tsv) to a copy of a file.

Usage: apply_mutant.py [--check] FILE OLD NEW [CONTEXT]
OLD is a whole line without its indentation; it must be found exactly once in FILE, or once
next to the neighbour that CONTEXT gives as "prev:<line>" or "next:<line>" (blank lines not
counted). The line is replaced by NEW with the old indentation (--check: FILE is not written).
Exit code 1, with the number of lines found on stderr, when the line is not found exactly
once, NEW equals OLD, or CONTEXT is malformed.
"""
import sys


def main():
    args = sys.argv[1:]
    check = bool(args) and args[0] == '--check'
    if check:
        args = args[1:]
    if len(args) not in (3, 4):
        sys.stderr.write(__doc__)
        return 2
    path, old, new = args[:3]
    ctx = args[3] if len(args) > 3 else ''
    if new.strip() == old.strip():
        sys.stderr.write('new text equals old text\n')
        return 1
    try:
        with open(path) as f:
            lines = f.read().split('\n')
    except OSError as e:
        sys.stderr.write('file not readable: %s\n' % e)
        return 1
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
        sys.stderr.write('context not understood: %s\n' % ctx)
        return 1
    if len(hits) != 1:
        sys.stderr.write('old text found %d times%s\n'
                         % (len(hits), ' next to its context' if ctx else ''))
        return 1
    if check:
        return 0
    i = hits[0]
    indent = lines[i][:len(lines[i]) - len(lines[i].lstrip())]
    lines[i] = indent + new
    with open(path, 'w') as f:
        f.write('\n'.join(lines))
    return 0


if __name__ == '__main__':
    sys.exit(main())
