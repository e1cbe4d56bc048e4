# QC-LDPC code description and validator

import dataclasses
import numpy as np

# Specification limits
Z_MIN = 16
Z_MAX = 256
NB_MAX = 128
MB_MIN = 3
MB_MAX = 32
N_MAX = 32768
ENTRIES_MAX = 640
ROW_DEGREE_MIN = 7
ROW_DEGREE_MAX = 20
COLUMN_DEGREE_MIN = 1
COLUMN_DEGREE_MAX = 8
POOL_ENTRIES = 12288
REGION_ALIGN = 8
CRC_BITS = 32
WEIGHT_ENTRIES = 16

# Entry word fields
ENTRY_COLUMN_MASK = 0x7F
ENTRY_SHIFT_LSB = 7
ENTRY_SHIFT_MASK = 0xFF
ENTRY_END_BIT = 15
ENTRY_RESERVED_MASK = 0x3FF << 16

RULE_TEXT = {
    1: "Z is not a multiple of 4 in 16..256",
    2: "m_b, n_b or N out of range",
    3: "entry count or end-of-layer flags wrong",
    4: "entry column, shift or reserved bits out of range",
    5: "a (row, column) pair appears twice",
    6: "row degree outside 7..20",
    7: "column degree outside 1..8",
    8: "parity part is not dual-diagonal",
    9: "shortening, puncturing or CRC length wrong",
    10: "entry region misaligned or past the pool",
}


def entry_word(column, shift, end):
    return (column & ENTRY_COLUMN_MASK) | ((shift & ENTRY_SHIFT_MASK) << ENTRY_SHIFT_LSB) | (
        int(bool(end)) << ENTRY_END_BIT)


def split_word(word):
    return (word & ENTRY_COLUMN_MASK, (word >> ENTRY_SHIFT_LSB) & ENTRY_SHIFT_MASK,
            (word >> ENTRY_END_BIT) & 1)


@dataclasses.dataclass
class Code:
    """Code parameters and circulant entries in processing order.

    layers is a list of lists of (column, shift) pairs, layer 0 first, each
    inner list in the column order the decoder follows.
    """
    name: str
    z: int
    nb: int
    mb: int
    layers: list
    s: int = 0
    p: int = 0
    crc: bool = False
    weights: tuple = (1,) * WEIGHT_ENTRIES
    base: int = 0

    # Derived sizes
    @property
    def kb(self):
        return self.nb - self.mb

    @property
    def n(self):
        return self.nb * self.z

    @property
    def k(self):
        return self.kb * self.z

    @property
    def e(self):
        return self.n - self.s - self.p

    @property
    def payload_bits(self):
        """Information bits the user supplies (CRC excluded)."""
        return self.k - self.s - (CRC_BITS if self.crc else 0)

    @property
    def count(self):
        return sum(len(layer) for layer in self.layers)

    def words(self):
        out = []
        for layer in self.layers:
            for place, (column, shift) in enumerate(layer):
                out.append(entry_word(column, shift, place == len(layer) - 1))
        return out

    def flat(self):
        """Entries as arrays (layer, column, shift) in processing order."""
        rows, columns, shifts = [], [], []
        for index, layer in enumerate(self.layers):
            for column, shift in layer:
                rows.append(index)
                columns.append(column)
                shifts.append(shift)
        return np.array(rows), np.array(columns), np.array(shifts)

    def weight(self, iteration):
        return self.weights[min(iteration, WEIGHT_ENTRIES - 1)]

    def weight_word(self):
        value = 0
        for index, w in enumerate(self.weights):
            value |= (w & 3) << (2 * index)
        return value

    def row_degrees(self):
        return [len(layer) for layer in self.layers]

    def column_degrees(self):
        degree = [0] * self.nb
        for layer in self.layers:
            for column, _ in layer:
                degree[column] += 1
        return degree

    def base_matrix(self):
        """m_b x n_b array of shifts, -1 where no circulant."""
        matrix = -np.ones((self.mb, self.nb), dtype=np.int64)
        for row, layer in enumerate(self.layers):
            for column, shift in layer:
                matrix[row, column] = shift
        return matrix

    def dual_diagonal(self):
        """Return (r, x) of the parity part, assuming the code validates."""
        matrix = self.base_matrix()
        column = matrix[:, self.kb]
        rows = [row for row in range(self.mb) if column[row] >= 0]
        return rows[1], int(column[0])

    def parity_check_matrix(self):
        """Dense M x N uint8 H; check lane i of row block l meets lane (i+s) mod Z."""
        z = self.z
        h = np.zeros((self.mb * z, self.n), dtype=np.uint8)
        lanes = np.arange(z)
        for row, layer in enumerate(self.layers):
            for column, shift in layer:
                h[row * z + lanes, column * z + (lanes + shift) % z] = 1
        return h

    def validate(self, lanes=Z_MAX):
        return validate_words(self.z, self.nb, self.mb, self.words(), self.s, self.p, self.crc,
                              self.base, lanes)


def validate_words(z, nb, mb, words, s, p, crc, base, lanes=Z_MAX):
    """Apply the validation rules in order and return the first broken one (0 when valid).

    lanes is the build's LANES, the largest Z it accepts.
    """
    # Rule 1
    if z % 4 != 0 or z < Z_MIN or z > lanes:
        return 1

    # Rule 2
    if mb < MB_MIN or mb > MB_MAX or nb < mb + 1 or nb > NB_MAX or nb * z > N_MAX:
        return 2

    # Rule 3
    count = len(words)
    ends = [(word >> ENTRY_END_BIT) & 1 for word in words]
    if count < 1 or count > ENTRIES_MAX or sum(ends) != mb or not ends[-1]:
        return 3

    # Rule 4
    for word in words:
        column, shift, _ = split_word(word)
        if column >= nb or shift >= z or word & ENTRY_RESERVED_MASK or word >> 26:
            return 4

    # Split into layers
    layers = []
    current = []
    for word in words:
        column, shift, end = split_word(word)
        current.append((column, shift))
        if end:
            layers.append(current)
            current = []

    # Rule 5
    for layer in layers:
        columns = [column for column, _ in layer]
        if len(set(columns)) != len(columns):
            return 5

    # Rule 6
    if any(len(layer) < ROW_DEGREE_MIN or len(layer) > ROW_DEGREE_MAX for layer in layers):
        return 6

    # Rule 7
    degree = [0] * nb
    for layer in layers:
        for column, _ in layer:
            degree[column] += 1
    if any(d < COLUMN_DEGREE_MIN or d > COLUMN_DEGREE_MAX for d in degree):
        return 7

    # Rule 8
    kb = nb - mb
    matrix = -np.ones((mb, nb), dtype=np.int64)
    for row, layer in enumerate(layers):
        for column, shift in layer:
            matrix[row, column] = shift
    first = matrix[:, kb]
    rows = [row for row in range(mb) if first[row] >= 0]
    if len(rows) != 3 or rows[0] != 0 or rows[2] != mb - 1 or not 0 < rows[1] < mb - 1:
        return 8
    if first[rows[1]] != 0 or first[0] != first[mb - 1]:
        return 8
    for i in range(1, mb):
        column = matrix[:, kb + i]
        used = [row for row in range(mb) if column[row] >= 0]
        if used != [i - 1, i] or column[i - 1] != 0 or column[i] != 0:
            return 8

    # Rule 9
    n = nb * z
    k = kb * z
    if s < 0 or p < 0 or s + p >= n or s > k:
        return 9
    if p > n - k:
        return 9
    if crc and (k - s - CRC_BITS < 8 or (k - s - CRC_BITS) % 8 != 0):
        return 9

    # Rule 10
    if base % REGION_ALIGN != 0 or base < 0 or base + count > POOL_ENTRIES:
        return 10
    return 0


def has_four_cycle(code):
    """True when two block rows and two block columns close a length-4 cycle."""
    matrix = code.base_matrix()
    z = code.z
    for row_a in range(code.mb):
        for row_b in range(row_a + 1, code.mb):
            both = np.nonzero((matrix[row_a] >= 0) & (matrix[row_b] >= 0))[0]
            if len(both) < 2:
                continue
            difference = (matrix[row_a, both] - matrix[row_b, both]) % z
            if len(np.unique(difference)) != len(difference):
                return True
    return False


# Code file text format


def write_code(code, path, header=None):
    lines = []
    if header:
        lines.extend("# " + line for line in header)
    lines.append(f"name {code.name}")
    lines.append(f"z {code.z}")
    lines.append(f"nb {code.nb}")
    lines.append(f"mb {code.mb}")
    lines.append(f"s {code.s}")
    lines.append(f"p {code.p}")
    lines.append(f"crc {int(code.crc)}")
    lines.append("weights " + " ".join(str(w) for w in code.weights))
    lines.append(f"base {code.base}")
    for layer in code.layers:
        lines.append("layer " + " ".join(f"{column}:{shift}" for column, shift in layer))
    with open(path, "w") as handle:
        handle.write("\n".join(lines) + "\n")


def read_code(path):
    fields = {}
    layers = []
    with open(path) as handle:
        for number, raw in enumerate(handle, 1):
            line = raw.split("#", 1)[0].strip()
            if not line:
                continue
            key, _, rest = line.partition(" ")
            if key == "layer":
                layer = []
                for item in rest.split():
                    column, shift = item.split(":")
                    layer.append((int(column), int(shift)))
                layers.append(layer)
            elif key == "weights":
                fields[key] = tuple(int(w) for w in rest.split())
            elif key in ("name",):
                fields[key] = rest.strip()
            elif key in ("z", "nb", "mb", "s", "p", "crc", "base"):
                fields[key] = int(rest)
            else:
                raise ValueError(f"{path}:{number}: unknown key {key!r}")
    missing = {"name", "z", "nb", "mb", "s", "p", "crc", "weights", "base"} - set(fields)
    if missing:
        raise ValueError(f"{path}: missing {sorted(missing)}")
    if len(fields["weights"]) != WEIGHT_ENTRIES or any(w not in (0, 1, 2, 3)
                                                       for w in fields["weights"]):
        raise ValueError(f"{path}: weights must be 16 values in 0..3")
    return Code(name=fields["name"], z=fields["z"], nb=fields["nb"], mb=fields["mb"],
                layers=layers, s=fields["s"], p=fields["p"], crc=bool(fields["crc"]),
                weights=fields["weights"], base=fields["base"])
