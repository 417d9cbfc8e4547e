#!/usr/bin/env python3
# =============================================================================
# gen_tp_tables.py : writes the transform deprecoder constant tables
# =============================================================================
"""Write alm_tp_table_pkg.sv.

The package holds, for each of the 53 transform-precoding sizes M_RB =
2^a 3^b 5^c <= 270 in ascending order, the factors of M_sc = 12 M_RB, the
stage count and per-stage shifts, the output constant C and the output digit
steps u_d, all by the rules of the interface specification, section 6.10. It
also holds the twiddle tables in reduced form, a quarter wave of T_1024 and
half tables of T_729 and T_125, which the butterfly unfolds by the symmetries
that the rounding rule keeps.
"""

import argparse
import math
from pathlib import Path

OUTPUT = Path(__file__).resolve().with_name("alm_tp_table_pkg.sv")

MRB_MAX = 270
STAGES_MAX = 7
TW_ONE = 16384
TW_DIMS = (1024, 729, 125)

# Field widths of the package, checked against the values
MRB_W = 9
MSC_W = 12
P_W = 4
Q_W = 3
S_W = 2
STAGE_COUNT_W = 3
SHIFT_W = 2
C_W = 16
U1_W = 10
U2_W = 10
U3_W = 7
SIZE_W = 6
TW_W = 16

# Reduced twiddle tables: entries held and index width
QUARTER_1024 = 256
HALF_729 = 365
HALF_125 = 63
INDEX_W = {1024: 8, 729: 9, 125: 6}
HELD = {1024: QUARTER_1024, 729: HALF_729, 125: HALF_125}


# =============================================================================
# Sizes
# =============================================================================


def sizes():
    out = []
    for mrb in range(1, MRB_MAX + 1):
        rest = mrb
        for prime in (2, 3, 5):
            while rest % prime == 0:
                rest //= prime
        if rest == 1:
            out.append(mrb)
    return out


def factor(msc):
    exponents = []
    for prime in (2, 3, 5):
        e = 0
        while msc % prime == 0:
            msc //= prime
            e += 1
        exponents.append(e)
    assert msc == 1
    return tuple(exponents)


def radices(p, q, s):
    return [4] * (p // 2) + [2] * (p % 2) + [3] * q + [5] * s


def shifts(stage_radices):
    product = 1
    previous = 0
    out = []
    for r in stage_radices:
        product *= r
        h = product.bit_length() // 2
        out.append(h - previous)
        previous = h
    return out, previous


def output_constant(msc, total_shift):
    """floor(2^(14 + H) / sqrt(M_sc) + 0.5) in integer arithmetic.

    c is the answer when (2c - 1)^2 M_sc <= 4^(15 + H) < (2c + 1)^2 M_sc.
    """
    bound = 4 ** (15 + total_shift)
    c = (math.isqrt(bound // msc) + 1) // 2
    while (2 * c + 1) ** 2 * msc <= bound:
        c += 1
    while c > 0 and (2 * c - 1) ** 2 * msc > bound:
        c -= 1
    return c


def size_row(mrb):
    msc = 12 * mrb
    p, q, s = factor(msc)
    n1, n2, n3 = 2**p, 3**q, 5**s
    stage_radices = radices(p, q, s)
    stage_shifts, total = shifts(stage_radices)
    u1 = pow(msc // n1, -1, n1)
    u2 = pow(msc // n2, -1, n2)
    u3 = pow(msc // n3, -1, n3) if n3 > 1 else 0
    return {
        "mrb": mrb,
        "msc": msc,
        "p": p,
        "q": q,
        "s": s,
        "radices": stage_radices,
        "shifts": stage_shifts,
        "c": output_constant(msc, total),
        "u1": u1,
        "u2": u2,
        "u3": u3,
    }


# =============================================================================
# Twiddles
# =============================================================================


def round_half_up(x):
    """floor(x + 0.5), refusing a value too close to a rounding boundary."""
    fraction = (x + 0.5) - math.floor(x + 0.5)
    assert min(fraction, 1.0 - fraction) > 1e-6, f"{x} is too close to a boundary"
    return math.floor(x + 0.5)


def twiddle(n, e):
    angle = 2.0 * math.pi * e / n
    return (round_half_up(TW_ONE * math.cos(angle)), round_half_up(TW_ONE * math.sin(angle)))


def unfold(n, e, table):
    """T_N(e) from a reduced table, as the butterfly forms it."""
    if n == 1024:
        quadrant, offset = divmod(e, QUARTER_1024)
        re, im = table[offset]
        for _ in range(quadrant):
            re, im = -im, re
        return re, im
    if e < HELD[n]:
        return table[e]
    re, im = table[n - e]
    return re, -im


def check_twiddles(tables):
    for n in TW_DIMS:
        for e in range(n):
            assert unfold(n, e, tables[n]) == twiddle(n, e), f"T_{n}({e}) does not unfold"
    assert twiddle(729, 243) == (-8192, 14189)


def check_sizes(rows):
    assert len(rows) == 53
    for row in rows:
        assert row["msc"] < 2**MSC_W and 2 <= row["p"] <= 10 and 1 <= row["q"] <= 6
        assert len(row["radices"]) <= STAGES_MAX and row["s"] <= 3
        assert all(0 <= h < 2**SHIFT_W for h in row["shifts"])
        assert 11891 <= row["c"] <= 22562 and row["c"] < 2 ** (C_W - 1)
    known = {
        1: ([4, 3], [1, 1], 18919),
        2: ([4, 2, 3], [1, 1, 0], 13377),
        5: ([4, 3, 5], [1, 1, 1], 16921),
        27: ([4, 3, 3, 3, 3], [1, 1, 1, 0, 1], 14564),
        162: ([4, 2, 3, 3, 3, 3, 3], [1, 1, 0, 1, 1, 1, 0], 11891),
        270: ([4, 2, 3, 3, 3, 3, 5], [1, 1, 0, 1, 1, 1, 1], 18422),
    }
    by_mrb = {row["mrb"]: row for row in rows}
    for mrb, (stage_radices, stage_shifts, c) in known.items():
        row = by_mrb[mrb]
        assert (row["radices"], row["shifts"], row["c"]) == (stage_radices, stage_shifts, c), mrb


# =============================================================================
# Package text
# =============================================================================


def signed_literal(value, width):
    return f"-{width}'sd{-value}" if value < 0 else f"{width}'sd{value}"


def array_text(name, width_text, values, width, per_line=8, comment=None):
    cells = [f"{width}'d{v}" for v in values]
    pad = max(len(c) for c in cells)
    cells = [c.rjust(pad) for c in cells]
    lines = [", ".join(cells[i:i + per_line]) for i in range(0, len(cells), per_line)]
    body = ",\n      ".join(lines)
    head = f"  // {comment}\n" if comment else ""
    return (f"{head}  localparam logic {width_text} {name}[TP_SIZES] = '{{\n"
            f"      {body}\n  }};\n")


def shift_array_text(rows):
    cells = []
    for row in rows:
        stage_shifts = row["shifts"] + [0] * (STAGES_MAX - len(row["shifts"]))
        digits = ", ".join(f"2'd{h}" for h in reversed(stage_shifts))
        cells.append(f"{{{digits}}}")
    lines = []
    for index, (row, cell) in enumerate(zip(rows, cells)):
        separator = "," if index < len(rows) - 1 else " "
        lines.append(f"      {cell}{separator}  // {index:2d}: M_RB {row['mrb']}")
    body = "\n".join(lines)
    return ("  // Stage t shift h_t in bits [t], stages past the last zero\n"
            "  localparam logic [TP_STAGES-1:0][1:0] TP_SIZE_SHIFT[TP_SIZES] = '{\n"
            f"{body}\n  }};\n")


def size_of_text(rows):
    lines = [
        "  // {valid, size index} of an M_RB",
        "  function automatic logic [TP_SIZE_W:0] tp_size_of(logic [TP_MRB_W-1:0] mrb);",
        "    logic [TP_SIZE_W:0] size;",
        "    unique case (mrb)",
    ]
    for index, row in enumerate(rows):
        key = f"{MRB_W}'d{row['mrb']}:"
        lines.append(f"      {key:<8} size = {{1'b1, {SIZE_W}'d{index}}};")
    lines += [
        "      default: size = '0;",
        "    endcase",
        "    return size;",
        "  endfunction",
        "",
    ]
    return "\n".join(lines)


SIZE_INFO_TEXT = """\
  typedef struct packed {
    logic [TP_MRB_W-1:0]        mrb;
    logic [11:0]                msc;
    logic [3:0]                 p;
    logic [2:0]                 q;
    logic [1:0]                 s;
    logic [2:0]                 stages;
    logic [TP_STAGES-1:0][1:0]  shift;
    logic [15:0]                c;
    logic [9:0]                 u1;
    logic [9:0]                 u2;
    logic [6:0]                 u3;
  } tp_size_t;

  // Every field of a size, zero past the last size. A read of the arrays with
  // an index of TP_SIZE_W bits must be guarded like this one, because the
  // index can pass their end.
  function automatic tp_size_t tp_size_info(logic [TP_SIZE_W-1:0] index);
    tp_size_t info;
    info = '0;
    if (index < TP_SIZE_W'(TP_SIZES)) begin
      info = '{
          mrb: TP_SIZE_MRB[index],
          msc: TP_SIZE_MSC[index],
          p: TP_SIZE_P[index],
          q: TP_SIZE_Q[index],
          s: TP_SIZE_S[index],
          stages: TP_SIZE_STAGES[index],
          shift: TP_SIZE_SHIFT[index],
          c: TP_SIZE_C[index],
          u1: TP_SIZE_U1[index],
          u2: TP_SIZE_U2[index],
          u3: TP_SIZE_U3[index]
      };
    end
    return info;
  endfunction

"""


def twiddle_function_text(n, table, comment):
    width = INDEX_W[n]
    name = f"tp_twiddle_{n}"
    lines = [
        f"  // {comment}",
        f"  function automatic tp_twiddle_t {name}(logic [{width - 1}:0] index);",
        "    tp_twiddle_t value;",
        "    unique case (index)",
    ]
    for e, (re, im) in enumerate(table):
        key = f"{width}'d{e}:"
        lines.append(f"      {key:<7} value = '{{{signed_literal(re, TW_W):>10}, "
                     f"{signed_literal(im, TW_W):>10}}};")
    if len(table) < 2**width:
        lines.append("      default: value = '{16'sd0, 16'sd0};")
    lines += [
        "    endcase",
        "    return value;",
        "  endfunction",
        "",
    ]
    return "\n".join(lines)


def package_text(rows, tables):
    rule = "// " + "=" * 77
    section = "  // " + "-" * 75
    parts = [
        rule,
        "// alm_tp_table_pkg.sv : transform deprecoder sizes and twiddles, generated",
        rule,
        "",
        "// Generated by rtl/tp/gen_tp_tables.py. Do not edit; run the script again",
        "// instead.",
        "",
        "package alm_tp_table_pkg;",
        "",
        "  import alm_pkg::*;",
        "  import alm_tp_pkg::*;",
        "",
        section,
        "  // Sizes",
        section,
        "",
        "  // Size index 0 to 52 in ascending M_RB",
        array_text("TP_SIZE_MRB", "[TP_MRB_W-1:0]", [r["mrb"] for r in rows], MRB_W),
        array_text("TP_SIZE_MSC", f"[{MSC_W - 1}:0]", [r["msc"] for r in rows], MSC_W,
                   comment="M_sc = 12 M_RB"),
        array_text("TP_SIZE_P", f"[{P_W - 1}:0]", [r["p"] for r in rows], P_W, per_line=12,
                   comment="N1 = 2^p"),
        array_text("TP_SIZE_Q", f"[{Q_W - 1}:0]", [r["q"] for r in rows], Q_W, per_line=12,
                   comment="N2 = 3^q"),
        array_text("TP_SIZE_S", f"[{S_W - 1}:0]", [r["s"] for r in rows], S_W, per_line=12,
                   comment="N3 = 5^s"),
        array_text("TP_SIZE_STAGES", f"[{STAGE_COUNT_W - 1}:0]",
                   [len(r["radices"]) for r in rows], STAGE_COUNT_W, per_line=12,
                   comment="Stage count"),
        shift_array_text(rows),
        array_text("TP_SIZE_C", f"[{C_W - 1}:0]", [r["c"] for r in rows], C_W,
                   comment="Output constant C"),
        array_text("TP_SIZE_U1", f"[{U1_W - 1}:0]", [r["u1"] for r in rows], U1_W,
                   comment="Output digit steps u_d, u_3 = 0 when N3 = 1"),
        array_text("TP_SIZE_U2", f"[{U2_W - 1}:0]", [r["u2"] for r in rows], U2_W),
        array_text("TP_SIZE_U3", f"[{U3_W - 1}:0]", [r["u3"] for r in rows], U3_W),
        size_of_text(rows),
        SIZE_INFO_TEXT,
        section,
        "  // Twiddles",
        section,
        "",
        "  typedef struct packed {",
        "    logic signed [TP_TW_W-1:0] re;",
        "    logic signed [TP_TW_W-1:0] im;",
        "  } tp_twiddle_t;",
        "",
        f"  localparam int TP_TW_QUARTER_1024 = {QUARTER_1024};",
        f"  localparam int TP_TW_HALF_729     = {HALF_729};",
        f"  localparam int TP_TW_HALF_125     = {HALF_125};",
        "",
        twiddle_function_text(
            1024, tables[1024],
            "T_1024(e) for e = 0 to 255, T_1024(e + 256) = j T_1024(e)"),
        twiddle_function_text(
            729, tables[729],
            "T_729(e) for e = 0 to 364, T_729(729 - e) = conj(T_729(e))"),
        twiddle_function_text(
            125, tables[125],
            "T_125(e) for e = 0 to 62, T_125(125 - e) = conj(T_125(e))"),
        "endpackage",
        "",
    ]
    return "\n".join(parts)


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--output", type=Path, default=OUTPUT)
    args = parser.parse_args()
    rows = [size_row(mrb) for mrb in sizes()]
    check_sizes(rows)
    tables = {n: [twiddle(n, e) for e in range(HELD[n])] for n in TW_DIMS}
    check_twiddles(tables)
    args.output.write_text(package_text(rows, tables))


if __name__ == "__main__":
    main()
