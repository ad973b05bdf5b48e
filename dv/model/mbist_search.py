# =============================================================================
# mbist_search.py : exhaustive search for a spare assignment
# =============================================================================
"""Decides by brute force whether spare rows and columns cover a fail set.

The search shares no code with the analyzer model. It tries every set of
failing rows up to the free spare rows together with every set of failing
IOs up to the free spare columns, so it is meant for the small fail sets of
the test cases and self-tests.
"""

from itertools import combinations


def subsets(items, limit):
    for size in range(min(limit, len(items)) + 1):
        yield from combinations(items, size)


def assignments(cells, free_rows, free_cols):
    """Every (rows, ios) within the spare counts that covers all cells."""
    cells = {(int(row), int(io)) for row, io in cells}
    rows = sorted({row for row, _ in cells})
    ios = sorted({io for _, io in cells})
    for row_set in subsets(rows, max(free_rows, 0)):
        for io_set in subsets(ios, max(free_cols, 0)):
            if all(row in row_set or io in io_set for row, io in cells):
                yield set(row_set), set(io_set)


def repairable(cells, free_rows, free_cols):
    """True when some assignment of the free spares covers every cell."""
    return next(assignments(cells, free_rows, free_cols), None) is not None
