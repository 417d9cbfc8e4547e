#!/usr/bin/env python3
# =============================================================================
# ldpc_schedule_cycles.py : decoder cycles per iteration from the edge table
# =============================================================================
"""Count the decoder's cycles per iteration for every row count.

The edge table is read from alm_ldpc_tables.sv and the sequencer's issue rules
are applied cycle by cycle: one edge read per cycle in table order, a read of
a column waits until the write of that column by an earlier layer has landed,
a layer's last read waits until the previous layer's write phase has room,
and a layer's first read (its check-message read) never meets a check-message
write. The pipeline constants below must match alm_ldpc_seq and alm_ldpc_dp.
"""

import argparse
import re
from pathlib import Path

# Cycles from a layer's last read issue to the write of its first edge
WRITE_LATENCY = 6
# Cycles from a layer's last read issue to its check-message write
CHECK_WRITE_LATENCY = 5


def read_table(path):
    pattern = r"entry <= \{1'b(\d), \d+'d\d+, \d+'d(\d+), \d+'d(\d+), \d+'h[0-9a-f]+\};"
    edges = []
    for match in re.finditer(pattern, path.read_text()):
        edges.append((int(match.group(3)), int(match.group(2)), int(match.group(1))))
    graphs = {}
    rows = []
    graph = 1
    for column, position, last in edges:
        if position == 0:
            rows.append([])
        rows[-1].append(column)
        if last and len(rows) == (46 if graph == 1 else 42):
            graphs[graph] = rows
            rows = []
            graph = 2
    return graphs


def run(rows, iterations):
    """Return the cycle of the last posterior write after the given
    iterations, counting from the first read issue at cycle 0."""
    write_done = {}
    cycle = 0
    last_issue_prev = None
    degree_prev = 0
    check_writes = set()
    last_write = 0
    for _ in range(iterations):
        for row in rows:
            degree = len(row)
            for position, column in enumerate(row):
                earliest = write_done.get(column, -1) + 1
                cycle = max(cycle, earliest)
                if position == 0:
                    while cycle in check_writes:
                        cycle += 1
                if position == degree - 1 and last_issue_prev is not None:
                    cycle = max(cycle, last_issue_prev + degree_prev)
                if position == degree - 1:
                    last_issue = cycle
                cycle += 1
            for position, column in enumerate(row):
                write_done[column] = last_issue + WRITE_LATENCY + position
            last_write = last_issue + WRITE_LATENCY + degree - 1
            check_writes.add(last_issue + CHECK_WRITE_LATENCY)
            last_issue_prev = last_issue
            degree_prev = degree
    return last_write + 1


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    here = Path(__file__).resolve().parent
    parser.add_argument("--table", type=Path, default=here / "alm_ldpc_tables.sv")
    parser.add_argument("--iterations", type=int, default=8)
    args = parser.parse_args()
    graphs = read_table(args.table)
    print(f"{'graph':>5} {'rows':>4} {'edges':>5} {'first':>6} {'steady':>6} {'total':>6}")
    for graph in (1, 2):
        for count in range(4, len(graphs[graph]) + 1):
            rows = graphs[graph][:count]
            edges = sum(len(r) for r in rows)
            one = run(rows, 1)
            total = run(rows, args.iterations)
            steady = (total - one) / max(1, args.iterations - 1)
            print(f"{graph:>5} {count:>4} {edges:>5} {one:>6} {steady:>6.1f} {total:>6}")


if __name__ == "__main__":
    main()
