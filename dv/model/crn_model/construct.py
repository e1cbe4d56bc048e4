# Base matrix construction for the team codes

import numpy as np

from .code import Code


def parity_entries(mb, kb, r, x):
    """Dual-diagonal parity circulants as {row: [(column, shift), ...]}."""
    rows = {row: [] for row in range(mb)}
    rows[0].append((kb, x))
    rows[r].append((kb, 0))
    rows[mb - 1].append((kb, x))
    for i in range(1, mb):
        rows[i - 1].append((kb + i, 0))
        rows[i].append((kb + i, 0))
    return rows


def assign_rows(column_degrees, row_capacity, rng):
    """Place each information column in distinct rows, filling every row exactly.

    Columns are taken from the highest degree down, each into the rows with the
    most room left (ties broken at random).
    """
    for _ in range(200):
        room = np.array(row_capacity, dtype=np.int64)
        rows_of = [None] * len(column_degrees)
        order = sorted(range(len(column_degrees)), key=lambda c: (-column_degrees[c], rng.random()))
        failed = False
        for column in order:
            key = room + rng.random(len(room)) * 0.5
            chosen = np.argsort(-key)[:column_degrees[column]]
            if (room[chosen] <= 0).any():
                failed = True
                break
            room[chosen] -= 1
            rows_of[column] = sorted(int(row) for row in chosen)
        if not failed and not room.any():
            return rows_of
    raise RuntimeError("row assignment failed")


def stride_rows(column_degrees, mb, stride):
    """Edge e of the column-ordered edge list goes to row (e * stride) mod m_b."""
    rows_of = []
    edge = 0
    for degree in column_degrees:
        rows = [(edge + step) * stride % mb for step in range(degree)]
        assert len(set(rows)) == degree
        rows_of.append(sorted(rows))
        edge += degree
    return rows_of


def choose_shifts(z, mb, nb, fixed, free, rng, avoid_cycles=True, preferred=None, tries=400):
    """Pick shifts for the free (row, column) positions, avoiding 4-cycles when asked.

    fixed maps (row, column) to a shift already chosen. preferred, when given,
    is tried first for every free position.
    """
    matrix = -np.ones((mb, nb), dtype=np.int64)
    for (row, column), shift in fixed.items():
        matrix[row, column] = shift

    def closes_cycle(row, column, shift):
        for other_row in range(mb):
            if other_row == row or matrix[other_row, column] < 0:
                continue
            both = np.nonzero((matrix[row] >= 0) & (matrix[other_row] >= 0))[0]
            if len(both) == 0:
                continue
            here = (shift - matrix[other_row, column]) % z
            there = (matrix[row, both] - matrix[other_row, both]) % z
            if (there == here).any():
                return True
        return False

    for row, column in free:
        candidates = []
        if preferred is not None:
            candidates.append(preferred)
        candidates.extend(int(value) for value in rng.integers(0, z, tries))
        for shift in candidates:
            if not avoid_cycles or not closes_cycle(row, column, shift):
                matrix[row, column] = shift
                break
        else:
            raise RuntimeError(f"no shift for ({row}, {column})")
    return matrix


def build_code(name, z, mb, kb, rows_of, r, x, rng, avoid_cycles=True, preferred=None, **params):
    """Code from information column rows and the dual-diagonal parity part."""
    nb = mb + kb
    fixed = {}
    for row, entries in parity_entries(mb, kb, r, x).items():
        for column, shift in entries:
            fixed[(row, column)] = shift
    free = [(row, column) for column, rows in enumerate(rows_of) for row in rows]
    rng.shuffle(free)
    free = [tuple(item) for item in free]
    matrix = choose_shifts(z, mb, nb, fixed, free, rng, avoid_cycles, preferred)
    layers = [[(int(column), int(matrix[row, column])) for column in range(nb)
               if matrix[row, column] >= 0] for row in range(mb)]
    return Code(name=name, z=z, nb=nb, mb=mb, layers=layers, **params)
