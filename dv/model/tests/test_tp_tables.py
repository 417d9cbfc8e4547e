# =============================================================================
# test_tp_tables.py : deprecoder constant tables against their rules
# =============================================================================

import math
import re
import subprocess
import sys
from decimal import Decimal, getcontext
from pathlib import Path

import pytest

ROOT = Path(__file__).resolve().parents[3]
PACKAGE = ROOT / "rtl" / "tp" / "alm_tp_table_pkg.sv"
GENERATOR = ROOT / "rtl" / "tp" / "gen_tp_tables.py"
STAGES = 7

# Sizes table of the interface specification, section 6.10: radices, shifts h_t, C
SPEC_ROWS = {
    1: ([4, 3], [1, 1], 18919),
    2: ([4, 2, 3], [1, 1, 0], 13377),
    5: ([4, 3, 5], [1, 1, 1], 16921),
    27: ([4, 3, 3, 3, 3], [1, 1, 1, 0, 1], 14564),
    162: ([4, 2, 3, 3, 3, 3, 3], [1, 1, 0, 1, 1, 1, 0], 11891),
    270: ([4, 2, 3, 3, 3, 3, 5], [1, 1, 0, 1, 1, 1, 1], 18422),
}


# =============================================================================
# Rules (interface specification, section 6.10)
# =============================================================================


def spec_sizes():
    """Every M_RB = 2^a 3^b 5^c up to 270, ascending."""
    out = []
    for a in range(9):
        for b in range(6):
            for c in range(4):
                mrb = 2**a * 3**b * 5**c
                if mrb <= 270:
                    out.append(mrb)
    return sorted(out)


def exponent(value, prime):
    count = 0
    while value % prime == 0:
        value //= prime
        count += 1
    return count


def spec_radices(msc):
    p, q, s = exponent(msc, 2), exponent(msc, 3), exponent(msc, 5)
    return [4] * (p // 2) + ([2] if p % 2 else []) + [3] * q + [5] * s


def spec_shifts(radices):
    shifts = []
    product = 1
    previous = 0
    for r in radices:
        product *= r
        bitlength = math.floor(math.log2(product)) + 1
        h = bitlength // 2
        shifts.append(h - previous)
        previous = h
    return shifts, previous


def spec_constant(msc, total):
    getcontext().prec = 60
    value = Decimal(2) ** (14 + total) / Decimal(msc).sqrt() + Decimal("0.5")
    return int(value.to_integral_value(rounding="ROUND_FLOOR"))


def spec_twiddle(n, e):
    angle = 2 * math.pi * e / n
    return math.floor(16384 * math.cos(angle) + 0.5), math.floor(16384 * math.sin(angle) + 0.5)


# =============================================================================
# Package text
# =============================================================================


def package_text():
    return PACKAGE.read_text()


def size_array(name):
    match = re.search(rf"{name}\[TP_SIZES\] = '\{{(.*?)\}};", package_text(), re.S)
    assert match, f"{name} not found"
    return [int(v) for v in re.findall(r"\d+'d(\d+)", match.group(1))]


def shift_array():
    match = re.search(r"TP_SIZE_SHIFT\[TP_SIZES\] = '\{(.*?)\n  \};", package_text(), re.S)
    assert match, "TP_SIZE_SHIFT not found"
    rows = []
    for line in match.group(1).strip().splitlines():
        fields = re.search(r"\{([^}]*)\}", line).group(1)
        values = [int(v) for v in re.findall(r"2'd(\d)", fields)]
        assert len(values) == STAGES
        rows.append(list(reversed(values)))
    return rows


def size_of_entries():
    match = re.search(r"function automatic logic \[TP_SIZE_W:0\] tp_size_of.*?endfunction",
                      package_text(), re.S)
    assert match, "tp_size_of not found"
    return {int(mrb): int(index)
            for mrb, index in re.findall(r"9'd(\d+):\s+size = \{1'b1, 6'd(\d+)\};", match.group(0))}


def twiddle_table(n):
    match = re.search(rf"function automatic tp_twiddle_t tp_twiddle_{n}\(.*?endfunction",
                      package_text(), re.S)
    assert match, f"tp_twiddle_{n} not found"
    table = {}
    pattern = r"(\d+)'d(\d+):\s+value = '\{\s*(-?)16'sd(\d+),\s*(-?)16'sd(\d+)\};"
    for _, e, re_sign, re_value, im_sign, im_value in re.findall(pattern, match.group(0)):
        table[int(e)] = (int(re_sign + re_value), int(im_sign + im_value))
    return table


def unfold(n, e, table):
    """T_N(e) from the stored part, by the symmetries the butterfly uses."""
    if n == 1024:
        quadrant, offset = divmod(e, 256)
        re_value, im_value = table[offset]
        for _ in range(quadrant):
            re_value, im_value = -im_value, re_value
        return re_value, im_value
    if e in table:
        return table[e]
    re_value, im_value = table[n - e]
    return re_value, -im_value


# =============================================================================
# Tests
# =============================================================================


def test_size_list():
    mrb = size_array("TP_SIZE_MRB")
    assert mrb == spec_sizes()
    assert len(mrb) == 53
    assert size_array("TP_SIZE_MSC") == [12 * m for m in mrb]


def test_factors_and_stages():
    mrb = size_array("TP_SIZE_MRB")
    p, q, s = size_array("TP_SIZE_P"), size_array("TP_SIZE_Q"), size_array("TP_SIZE_S")
    stages = size_array("TP_SIZE_STAGES")
    for index, m in enumerate(mrb):
        msc = 12 * m
        assert 2 ** p[index] * 3 ** q[index] * 5 ** s[index] == msc
        assert 2 <= p[index] <= 10 and 1 <= q[index] <= 6 and 0 <= s[index] <= 3
        assert stages[index] == len(spec_radices(msc)) <= STAGES


def test_shifts_and_constant():
    mrb = size_array("TP_SIZE_MRB")
    shifts = shift_array()
    constants = size_array("TP_SIZE_C")
    assert len(shifts) == len(constants) == len(mrb)
    for index, m in enumerate(mrb):
        radices = spec_radices(12 * m)
        want, total = spec_shifts(radices)
        assert shifts[index] == want + [0] * (STAGES - len(want)), f"M_RB {m}"
        assert constants[index] == spec_constant(12 * m, total), f"M_RB {m}"
    assert min(constants) == 11891 and max(constants) == 22562


def test_rows_of_the_specification():
    by_mrb = dict(zip(size_array("TP_SIZE_MRB"), range(53)))
    shifts = shift_array()
    constants = size_array("TP_SIZE_C")
    for m, (radices, row_shifts, constant) in SPEC_ROWS.items():
        index = by_mrb[m]
        assert spec_radices(12 * m) == radices
        assert shifts[index][:len(radices)] == row_shifts
        assert constants[index] == constant


def test_output_steps():
    mrb = size_array("TP_SIZE_MRB")
    p, q, s = size_array("TP_SIZE_P"), size_array("TP_SIZE_Q"), size_array("TP_SIZE_S")
    steps = [size_array(f"TP_SIZE_U{d}") for d in (1, 2, 3)]
    for index, m in enumerate(mrb):
        msc = 12 * m
        for d, n in enumerate((2 ** p[index], 3 ** q[index], 5 ** s[index])):
            u = steps[d][index]
            if n == 1:
                assert u == 0
            else:
                assert 0 < u < n and (u * (msc // n)) % n == 1, f"M_RB {m} u_{d + 1}"


def test_size_lookup():
    entries = size_of_entries()
    assert entries == {m: index for index, m in enumerate(spec_sizes())}


@pytest.mark.parametrize("n", [1024, 729, 125])
def test_every_twiddle(n):
    table = twiddle_table(n)
    assert sorted(table) == list(range({1024: 256, 729: 365, 125: 63}[n]))
    for e in range(n):
        assert unfold(n, e, table) == spec_twiddle(n, e), f"T_{n}({e})"
    assert all(-16384 <= v <= 16384 for pair in table.values() for v in pair)


def test_kernel_example():
    assert twiddle_table(729)[243] == (-8192, 14189)


def test_package_is_current(tmp_path):
    out = tmp_path / "alm_tp_table_pkg.sv"
    subprocess.run([sys.executable, str(GENERATOR), "--output", str(out)], check=True)
    assert out.read_text() == package_text(), "the committed package differs from the generator"
