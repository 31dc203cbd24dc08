#!/usr/bin/env python3
"""Check the constant tables over GF(2) with galois, independently of the generator's search."""

import itertools
import re
import subprocess
import sys
from pathlib import Path

import galois
import numpy as np

ROOT = Path(__file__).resolve().parent.parent
PACKAGE = ROOT / "rtl" / "wkl_tables_pkg.sv"
WINDOW = 256

GF2 = galois.GF(2)


def read_tables():
    text = PACKAGE.read_text()
    tables = {}
    for match in re.finditer(r"localparam\s+[^=]*?\b(\w+)\s*(\[\d+\])?\s*=\s*('\{[^}]*\}|[^;]+);", text):
        name, value = match.group(1), match.group(3)
        numbers = [int(literal.split("'h")[1], 16) if "'h" in literal else int(literal)
                   for literal in re.findall(r"\d+'h[0-9a-fA-F]+|\b\d+\b", value.replace("'{", ""))]
        tables[name] = numbers if value.startswith("'{") else numbers[0]
    return tables


def bit_matrix(rows, width):
    return GF2(np.array([[(row >> bit) & 1 for bit in range(width)] for row in rows], dtype=np.uint8))


def check_prpg(tables):
    rows = tables["PRPG_NEXT_MASK"]
    matrix = bit_matrix(rows, 64)
    # Ring structure: every row holds its ring neighbour and at most one tap
    extra = [row & ~(1 << ((stage + 1) % 64)) for stage, row in enumerate(rows)]
    ring = all((row >> ((stage + 1) % 64)) & 1 for stage, row in enumerate(rows))
    one_tap = all(bin(value).count("1") <= 1 for value in extra)
    sources = [value.bit_length() - 1 for value in extra if value]
    fanout = len(sources) == len(set(sources))
    if not (ring and one_tap and fanout):
        return False, "not a ring generator with single feedback taps"
    poly = galois.Poly(np.flip(np.array(characteristic_coefficients(matrix))), field=GF2)
    return poly.is_primitive(), f"characteristic polynomial {poly}"


def characteristic_coefficients(matrix):
    # Faddeev-LeVerrier does not work over GF(2), so take the minimal polynomial of a
    # Krylov sequence and check that its degree is the full 64
    size = matrix.shape[0]
    vector = GF2.Zeros(size)
    vector[0] = 1
    krylov = [vector]
    for _ in range(size):
        krylov.append(matrix @ krylov[-1])
    basis = GF2(np.stack(krylov[:size], axis=1))
    if np.linalg.matrix_rank(basis) != size:
        raise ValueError("Krylov basis is not full rank")
    coefficients = np.linalg.solve(basis, krylov[size])
    # x^64 = sum c_i x^i, so the polynomial is x^64 + sum c_i x^i
    return [int(value) for value in coefficients] + [1]


def check_misr(tables):
    poly_bits = (1 << tables["MISR_WIDTH"]) | tables["MISR_POLY"]
    coefficients = [(poly_bits >> bit) & 1 for bit in range(tables["MISR_WIDTH"], -1, -1)]
    poly = galois.Poly(coefficients, field=GF2)
    return poly.is_primitive(), f"MISR polynomial {poly}"


def check_phase_shifter(tables):
    masks = tables["PS_CLUSTER_MASK"] + tables["PS_SHARED_MASK"]
    if len(masks) != 124 or any(bin(mask).count("1") != 3 for mask in masks):
        return False, "expected 124 outputs of three taps"
    matrix = bit_matrix(tables["PRPG_NEXT_MASK"], 64)
    rows = bit_matrix(masks, 64)
    rank = int(np.linalg.matrix_rank(rows))
    if rank != 64:
        return False, f"rank {rank}"
    # Every stimulus bit of a 256-cycle pass as a linear function of the pass's
    # starting state: row vector m * A^t. No two may coincide.
    seen = {}
    current = rows
    for cycle in range(WINDOW):
        for output, row in enumerate(current):
            key = row.tobytes()
            if key in seen:
                return False, f"output {output} at cycle {cycle} repeats {seen[key]}"
            seen[key] = (output, cycle)
        current = current @ matrix
    return True, f"rank 64, {len(seen)} distinct stimulus functions over a {WINDOW}-cycle pass"


def check_columns(tables):
    cluster = tables["COMPACTOR_CLUSTER_COLUMN"]
    shared = tables["COMPACTOR_SHARED_COLUMN"]
    columns = cluster + shared
    if len(cluster) != 60 or len(shared) != 64:
        return False, "wrong column counts"
    if any(bin(column).count("1") != 3 for column in columns):
        return False, "a column is not of weight 3"
    if len(set(columns)) != 124 or set(cluster) & set(shared):
        return False, "columns not distinct or sets not disjoint"
    for first, second in itertools.permutations(columns, 2):
        if first & ~second == 0:
            return False, f"column {first:04x} hidden by an X in {second:04x}"
    usage = [sum((column >> bit) & 1 for column in columns) for bit in range(16)]
    return True, f"124 distinct weight-3 columns, output usage {min(usage)} to {max(usage)}"


def check_fresh():
    result = subprocess.run([sys.executable, str(ROOT / "scripts" / "gen_tables.py"), "--check"],
                            capture_output=True, text=True)
    return result.returncode == 0, (result.stdout + result.stderr).strip() or "generated files match"


def main():
    tables = read_tables()
    checks = [
        ("prpg_primitive", lambda: check_prpg(tables)),
        ("misr_primitive", lambda: check_misr(tables)),
        ("phase_shifter_independent", lambda: check_phase_shifter(tables)),
        ("compactor_columns", lambda: check_columns(tables)),
        ("tables_fresh", check_fresh),
    ]
    passed = failed = 0
    for name, check in checks:
        try:
            ok, detail = check()
        except Exception as error:  # a check that cannot run fails
            ok, detail = False, f"could not run: {error}"
        print(f"{'PASS' if ok else 'FAIL'} {name}: {detail}")
        passed += ok
        failed += not ok
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
