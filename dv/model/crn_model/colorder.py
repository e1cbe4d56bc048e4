# Column order for the check pipeline hazard rule

import collections
import random

PIPE_T = 10


def occurrences(code):
    """Per column, list of (layer, place) in processing order."""
    places = collections.defaultdict(list)
    for row, layer in enumerate(code.layers):
        for place, (column, _) in enumerate(layer):
            places[column].append((row, place))
    return places


def pair_cost(degrees, row_a, place_a, row_b, place_b, t=PIPE_T):
    """Static stall estimate between consecutive reads of one column.

    The distance wraps across the iteration boundary. Returns (distance, cycles).
    """
    mb = len(degrees)
    distance = (row_b - row_a) % mb or mb
    between = sum(degrees[(row_a + step) % mb] for step in range(1, distance))
    return distance, max(0, place_a + t - between - place_b)


def static_stalls(code, t=PIPE_T):
    """Predicted stall cycles per iteration in steady state, by layer distance."""
    degrees = code.row_degrees()
    by_distance = collections.Counter()
    for places in occurrences(code).values():
        for index, (row_a, place_a) in enumerate(places):
            row_b, place_b = places[(index + 1) % len(places)]
            distance, cycles = pair_cost(degrees, row_a, place_a, row_b, place_b, t)
            if cycles:
                by_distance[distance] += cycles
    return by_distance


def timeline_stalls(code, iterations, t=PIPE_T):
    """Cycle-level estimate over one frame, stalls attributed to layer distance.

    The first phase reads one entry per cycle unless the column is pending. The
    second phase of a layer starts after its first phase and after the previous
    layer's second phase, one entry per cycle, and clears the column T cycles
    after the nominal slot.
    """
    degrees = code.row_degrees()
    mb = code.mb
    free_at = {}
    last_row = {}
    by_distance = collections.Counter()
    now = 0
    second_start = -10**9
    previous_degree = 0
    for iteration in range(iterations):
        for row, layer in enumerate(code.layers):
            reads = []
            for column, _ in layer:
                ready = free_at.get(column, 0)
                if ready > now:
                    distance = (row - last_row[column]) % mb or mb
                    by_distance[distance] += ready - now
                    now = ready
                reads.append(now)
                now += 1
            second_start = max(now, second_start + previous_degree)
            previous_degree = len(layer)
            for place, (column, _) in enumerate(layer):
                free_at[column] = second_start + place + t
                last_row[column] = row
    return by_distance


def order_layers(code, t=PIPE_T, seed=1, rounds=200):
    """Reorder entries inside each layer to reduce the static stall estimate.

    Greedy start from the current order, then random in-layer swaps kept when
    the total cost does not rise. Returns a new list of layers.
    """
    rng = random.Random(seed)
    layers = [list(layer) for layer in code.layers]
    degrees = [len(layer) for layer in layers]
    mb = len(layers)

    # Rows holding each column
    rows_of = collections.defaultdict(list)
    for row, layer in enumerate(layers):
        for column, _ in layer:
            rows_of[column].append(row)

    def place_map():
        return {(row, column): place
                for row, layer in enumerate(layers)
                for place, (column, _) in enumerate(layer)}

    places = place_map()

    def column_cost(column):
        rows = rows_of[column]
        total = 0
        for index, row_a in enumerate(rows):
            row_b = rows[(index + 1) % len(rows)]
            total += pair_cost(degrees, row_a, places[(row_a, column)], row_b,
                               places[(row_b, column)], t)[1]
        return total

    def swap(row, i, j):
        layer = layers[row]
        layer[i], layer[j] = layer[j], layer[i]
        places[(row, layer[i][0])] = i
        places[(row, layer[j][0])] = j

    # Sort each layer by urgency: columns read again soon go first, columns read recently go last
    for row in range(mb):
        def urgency(entry):
            column = entry[0]
            rows = rows_of[column]
            index = rows.index(row)
            following = (rows[(index + 1) % len(rows)] - row) % mb or mb
            preceding = (row - rows[index - 1]) % mb or mb
            return (following - preceding, following)
        layers[row].sort(key=urgency)
    places = place_map()

    # Local search with in-layer swaps
    for _ in range(rounds):
        improved = False
        for row in range(mb):
            size = len(layers[row])
            for _ in range(size * 2):
                i, j = rng.randrange(size), rng.randrange(size)
                if i == j:
                    continue
                a, b = layers[row][i][0], layers[row][j][0]
                before = column_cost(a) + column_cost(b)
                swap(row, i, j)
                after = column_cost(a) + column_cost(b)
                if after > before:
                    swap(row, i, j)
                elif after < before:
                    improved = True
        if not improved and sum(column_cost(c) for c in rows_of) == 0:
            break
    return layers
