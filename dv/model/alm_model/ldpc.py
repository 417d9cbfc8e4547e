# =============================================================================
# ldpc.py : bit-exact layered offset min-sum decoder
# =============================================================================

import functools
from dataclasses import dataclass, field

import numpy as np

from . import crc
from .basegraph import GRAPH_COLUMNS, GRAPH_ROWS, SYSTEMATIC_COLUMNS, base_graph

APP_MAX = 511
C2V_MAX = 127
LLR_MAX = 127
FIRST_COLUMN = 2


# =============================================================================
# Schedule tables
# =============================================================================


@functools.lru_cache(maxsize=None)
def _row_tables(bg, zc):
    """Per row: columns and flat posterior index (edge, check lane)."""
    graph = base_graph(bg, zc)
    lanes = np.arange(zc)
    tables = []
    for cols, shifts in zip(graph.rows, graph.shifts):
        cols = np.array(cols, dtype=np.int64)
        shifts = np.array(shifts, dtype=np.int64)
        flat = cols[:, None] * zc + (lanes[None, :] + shifts[:, None]) % zc
        tables.append((cols, flat))
    return tuple(tables)


def row_count(bg, hw_new):
    """Rows scheduled for a high-water column."""
    return max(4, hw_new - (21 if bg == 1 else 9))


def last_column(bg):
    return GRAPH_COLUMNS[bg] - 1


# =============================================================================
# Results
# =============================================================================


@dataclass
class Iteration:
    sign_changes: int       # posterior writes that flipped the hard decision
    unsatisfied: int        # check lanes of scheduled rows with odd parity
    crc_checked: bool
    crc_ok: bool
    hard: np.ndarray = None


@dataclass
class DecodeResult:
    hard: np.ndarray        # (columns, zc) hard decisions, 1 where P < 0
    posterior: np.ndarray   # (columns, zc) final posterior
    iterations: int
    crc_ok: bool
    early: bool             # ended by early termination
    trace: list = field(default_factory=list)

    def data_bits(self, k_prime):
        return self.hard.ravel()[:k_prime].copy()


# =============================================================================
# Initial posterior
# =============================================================================


def initial_posterior(llr, bg, zc, k_prime, hw_new=None):
    """P before the first row: LLRs of columns 2..hw_new, fillers at +511."""
    columns = GRAPH_COLUMNS[bg]
    hw_new = last_column(bg) if hw_new is None else hw_new
    llr = np.asarray(llr, dtype=np.int64).reshape(columns, zc)
    if np.abs(llr).max(initial=0) > LLR_MAX:
        raise ValueError("channel LLRs exceed the 8-bit range")
    posterior = np.zeros((columns, zc), dtype=np.int64)
    posterior[FIRST_COLUMN:hw_new + 1] = llr[FIRST_COLUMN:hw_new + 1]
    flat = posterior.ravel()
    k = SYSTEMATIC_COLUMNS[bg] * zc
    flat[k_prime:k] = APP_MAX
    return posterior


# =============================================================================
# Decoder
# =============================================================================


def _crc_function(crc_kind):
    if crc_kind is None or callable(crc_kind):
        return crc_kind
    return lambda bits: crc.check(bits, crc_kind)


def decode(llr, bg, zc, k_prime, rows, iter_max, et_en=False, ms_offset=1,
           crc_kind="24B", hw_new=None, keep_hard=False):
    """Decode one CB.

    llr is the combined CB buffer in column layout (columns, zc), 8-bit
    values; columns 0, 1 and those above hw_new are ignored. crc_kind names
    the CB check over bits 0..K'-1 ("24B", or the TB CRC "24A" or "16" for
    C = 1), or is a function of the K' data bits.
    """
    if not 1 <= iter_max <= 31:
        raise ValueError("iteration limit out of range")
    if not 1 <= rows <= GRAPH_ROWS[bg]:
        raise ValueError("row count out of range")
    tables = _row_tables(bg, zc)[:rows]
    crc_check = _crc_function(crc_kind)
    posterior = initial_posterior(llr, bg, zc, k_prime, hw_new).ravel()
    messages = [np.zeros(flat.shape, dtype=np.int64) for _, flat in tables]
    trace = []
    early = False

    for iteration in range(1, iter_max + 1):
        sign_changes = 0

        # layers in row order
        for row, (_, flat) in enumerate(tables):
            old = posterior[flat]
            q = old - messages[row]
            magnitude = np.abs(q)
            negative = q < 0

            first = np.argmin(magnitude, axis=0)
            min1 = np.take_along_axis(magnitude, first[None, :], axis=0)[0]
            masked = magnitude.copy()
            np.put_along_axis(masked, first[None, :], np.iinfo(np.int64).max, axis=0)
            min2 = masked.min(axis=0)
            parity = np.bitwise_xor.reduce(negative, axis=0)

            edge = np.arange(q.shape[0])[:, None]
            chosen = np.where(edge == first[None, :], min2[None, :], min1[None, :])
            chosen = np.minimum(np.maximum(chosen - ms_offset, 0), C2V_MAX)
            message = np.where(negative ^ parity[None, :], -chosen, chosen)

            new = np.clip(q + message, -APP_MAX, APP_MAX)
            sign_changes += int(np.count_nonzero((new < 0) != (old < 0)))
            messages[row] = message
            posterior[flat] = new

        # syndrome over the scheduled rows
        hard = (posterior < 0).astype(np.uint8)
        unsatisfied = 0
        for _, flat in tables:
            unsatisfied += int(np.count_nonzero(np.bitwise_xor.reduce(hard[flat], axis=0)))

        record = Iteration(sign_changes, unsatisfied, False, False,
                           hard.reshape(-1, zc).copy() if keep_hard else None)
        trace.append(record)
        if et_en and sign_changes == 0 and unsatisfied == 0 and crc_check is not None:
            record.crc_checked = True
            record.crc_ok = bool(crc_check(hard[:k_prime]))
            if record.crc_ok:
                early = True
                break
        if iteration == iter_max:
            break

    hard = (posterior < 0).astype(np.uint8)
    crc_ok = bool(crc_check(hard[:k_prime])) if crc_check is not None else False
    columns = GRAPH_COLUMNS[bg]
    return DecodeResult(hard.reshape(columns, zc), posterior.reshape(columns, zc),
                        iteration, crc_ok, early, trace)


# =============================================================================
# Floating-point layered sum-product reference
# =============================================================================


def _phi(x):
    x = np.clip(x, 1e-12, 40.0)
    return -np.log(np.tanh(x / 2.0))


def decode_sum_product(llr, bg, zc, k_prime, rows, iterations, hw_new=None):
    """Layered sum-product with float arithmetic, fixed iterations.

    llr is float in column layout; punctured columns and those above hw_new
    start at zero and fillers at a large positive value.
    """
    columns = GRAPH_COLUMNS[bg]
    hw_new = last_column(bg) if hw_new is None else hw_new
    llr = np.asarray(llr, dtype=np.float64).reshape(columns, zc)
    posterior = np.zeros((columns, zc))
    posterior[FIRST_COLUMN:hw_new + 1] = llr[FIRST_COLUMN:hw_new + 1]
    posterior = posterior.ravel()
    posterior[k_prime:SYSTEMATIC_COLUMNS[bg] * zc] = 1e3
    tables = _row_tables(bg, zc)[:rows]
    messages = [np.zeros(flat.shape) for _, flat in tables]

    for _ in range(iterations):
        for row, (_, flat) in enumerate(tables):
            q = posterior[flat] - messages[row]
            magnitude = _phi(np.abs(q))
            negative = q < 0
            parity = np.bitwise_xor.reduce(negative, axis=0)
            total = magnitude.sum(axis=0)
            message = _phi(total[None, :] - magnitude)
            message = np.where(negative ^ parity[None, :], -message, message)
            messages[row] = message
            posterior[flat] = q + message

    return (posterior < 0).astype(np.uint8).reshape(columns, zc), posterior.reshape(columns, zc)


# =============================================================================
# Job-level entry
# =============================================================================


def decode_buffer(buffer, params):
    """Decode one CB from its saturated CB buffer [column - 2][lane]."""
    bg = 2 if params.desc.bg2 else 1
    columns = GRAPH_COLUMNS[bg]
    llr = np.zeros((columns, params.zc), dtype=np.int64)
    llr[FIRST_COLUMN:] = np.asarray(buffer, dtype=np.int64)[:columns - FIRST_COLUMN]
    if params.c > 1:
        kind = "24B"
    else:
        kind = "24A" if params.l_tb == 24 else "16"
    return decode(llr, bg, params.zc, params.k_prime, params.rows, params.desc.iter_max,
                  et_en=bool(params.desc.et_en), ms_offset=params.ms_offset, crc_kind=kind,
                  hw_new=params.hw_new)
