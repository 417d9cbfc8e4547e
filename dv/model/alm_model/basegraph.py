# =============================================================================
# basegraph.py : LDPC base graphs, lifting sets and shifts
# =============================================================================

import functools
from dataclasses import dataclass
from importlib import resources

import numpy as np

# =============================================================================
# Lifting sizes (TS 38.212 table 5.3.2-1)
# =============================================================================

SET_BASES = (2, 3, 5, 7, 9, 11, 13, 15)
MAX_LIFTING = 384

LIFTING_SET = {}
for _index, _base in enumerate(SET_BASES):
    _size = _base
    while _size <= MAX_LIFTING:
        LIFTING_SET[_size] = _index
        _size *= 2
LIFTING_SIZES = tuple(sorted(LIFTING_SET))

# columns, rows and systematic columns per base graph
GRAPH_COLUMNS = {1: 68, 2: 52}
GRAPH_ROWS = {1: 46, 2: 42}
SYSTEMATIC_COLUMNS = {1: 22, 2: 10}


def lifting_set(zc):
    """Set index i_LS of a lifting size, or None when zc is not one."""
    return LIFTING_SET.get(int(zc))


def is_lifting_size(zc):
    return int(zc) in LIFTING_SET


# =============================================================================
# Table files
# =============================================================================


@functools.lru_cache(maxsize=None)
def raw_table(bg):
    """Rows of (row, column, V for sets 0..7) from py3gpp's base-graph file."""
    if bg not in (1, 2):
        raise ValueError(f"no base graph {bg}")
    import py3gpp.codes

    text = resources.files(py3gpp.codes).joinpath(f"bg{bg}.csv").read_text()
    entries = []
    row = None
    for number, line in enumerate(text.splitlines()):
        fields = [f.strip() for f in line.split(";")]
        if number < 2 or len(fields) < 10 or not fields[1]:
            continue
        if fields[0]:
            row = int(fields[0])
        entries.append((row, int(fields[1]), tuple(int(v) for v in fields[2:10])))
    if row != GRAPH_ROWS[bg] - 1:
        raise ValueError(f"base graph {bg} table ends at row {row}")
    return tuple(entries)


# =============================================================================
# Lifted graph
# =============================================================================


@dataclass(frozen=True)
class BaseGraph:
    bg: int
    zc: int
    set_index: int
    rows: tuple       # per row: tuple of column indices in table order
    shifts: tuple     # per row: tuple of V mod Zc, aligned with rows

    @property
    def columns(self):
        return GRAPH_COLUMNS[self.bg]

    @property
    def systematic(self):
        return SYSTEMATIC_COLUMNS[self.bg]

    def degree(self, row):
        return len(self.rows[row])

    def edges(self, rows=None):
        count = GRAPH_ROWS[self.bg] if rows is None else rows
        return sum(len(self.rows[m]) for m in range(count))

    def matrix(self):
        """Shift matrix with -1 where there is no edge."""
        shifts = -np.ones((GRAPH_ROWS[self.bg], self.columns), dtype=np.int64)
        for m, (cols, vals) in enumerate(zip(self.rows, self.shifts)):
            shifts[m, list(cols)] = vals
        return shifts

    def syndrome(self, bits, rows=None):
        """Parity of every check lane; bits in column layout (columns, zc)."""
        bits = np.asarray(bits).reshape(self.columns, self.zc) & 1
        count = GRAPH_ROWS[self.bg] if rows is None else rows
        lanes = np.arange(self.zc)
        out = np.zeros((count, self.zc), dtype=np.uint8)
        for m in range(count):
            for col, shift in zip(self.rows[m], self.shifts[m]):
                out[m] ^= bits[col, (lanes + shift) % self.zc].astype(np.uint8)
        return out


@functools.lru_cache(maxsize=None)
def base_graph(bg, zc):
    """Base graph bg (1 or 2) lifted to zc, shifts V mod zc."""
    set_index = lifting_set(zc)
    if set_index is None:
        raise ValueError(f"{zc} is not a lifting size")
    rows = [[] for _ in range(GRAPH_ROWS[bg])]
    shifts = [[] for _ in range(GRAPH_ROWS[bg])]
    for row, col, values in raw_table(bg):
        rows[row].append(col)
        shifts[row].append(values[set_index] % zc)
    return BaseGraph(bg, zc, set_index, tuple(map(tuple, rows)), tuple(map(tuple, shifts)))
