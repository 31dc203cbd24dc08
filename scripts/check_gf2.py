#!/usr/bin/env python3
"""Check the committed GF(2) constant tables with galois and independent arithmetic."""

import itertools
import re
import sys
import traceback
from pathlib import Path

import galois
import numpy as np

ROOT = Path(__file__).resolve().parent.parent
sys.path.insert(0, str(Path(__file__).resolve().parent))

SV_PATH = ROOT / "rtl" / "wkl_tables_pkg.sv"
HEADER_PATH = ROOT / "dv" / "model" / "wkl_tables.h"
RST_PATH = ROOT / "doc" / "tables.rst"

PRPG_WIDTH = 64
CHANNELS = 16
CLUSTER_CHAINS = 60
SHARED_CHAINS = 64
PHASE_TAPS = 3
PHASE_FANOUT_LIMIT = 8
SHIFT_PASS = 256
ORBIT_HORIZON = 1 << 14
MISR_WIDTH = 32
COMPACTOR_OUTPUTS = 16
COLUMN_WEIGHT = 3


class CheckError(Exception):
    pass


def require(condition, message):
    if not condition:
        raise CheckError(message)


# Table parsing


def sv_array(text, name):
    match = re.search(rf"localparam\s+[^;]*?\b{name}\s*\[(\d+)\]\s*=\s*'\{{(.*?)\}};", text, re.S)
    require(match, f"{name} not found in the SystemVerilog package")
    size = int(match.group(1))
    values = []
    for item in match.group(2).split(","):
        item = item.strip()
        literal = re.fullmatch(r"(\d+)'h([0-9a-fA-F_]+)", item)
        if literal:
            values.append(int(literal.group(2).replace("_", ""), 16))
        elif re.fullmatch(r"\d+", item):
            values.append(int(item))
        else:
            raise CheckError(f"{name}: cannot parse element '{item}'")
    require(len(values) == size, f"{name}: declared {size} elements, found {len(values)}")
    return values


def sv_scalar(text, name):
    match = re.search(rf"localparam\s+[^;]*?\b{name}\s*=\s*([^;]+);", text)
    require(match, f"{name} not found in the SystemVerilog package")
    item = match.group(1).strip()
    literal = re.fullmatch(r"(\d+)'h([0-9a-fA-F_]+)", item)
    if literal:
        return int(literal.group(2).replace("_", ""), 16)
    require(re.fullmatch(r"\d+", item), f"{name}: cannot parse '{item}'")
    return int(item)


def header_array(text, name):
    match = re.search(rf"inline constexpr [\w:]+\s+{name}\[(\d+)\]\s*=\s*\{{(.*?)\}};", text, re.S)
    require(match, f"{name} not found in the C++ header")
    values = [int(item.strip().rstrip("uU"), 0) for item in match.group(2).split(",") if item.strip()]
    require(len(values) == int(match.group(1)), f"{name}: header size mismatch")
    return values


def header_scalar(text, name):
    match = re.search(rf"inline constexpr [\w:]+\s+{name}\s*=\s*([^;]+);", text)
    require(match, f"{name} not found in the C++ header")
    return int(match.group(1).strip().rstrip("uU"), 0)


def load_tables():
    text = SV_PATH.read_text()
    return {
        "next": sv_array(text, "PRPG_NEXT_MASK"),
        "inject": sv_array(text, "PRPG_INJECT_STAGE"),
        "cluster_masks": sv_array(text, "PS_CLUSTER_MASK"),
        "shared_masks": sv_array(text, "PS_SHARED_MASK"),
        "misr_width": sv_scalar(text, "MISR_WIDTH"),
        "misr_poly": sv_scalar(text, "MISR_POLY"),
        "cluster_columns": sv_array(text, "COMPACTOR_CLUSTER_COLUMN"),
        "shared_columns": sv_array(text, "COMPACTOR_SHARED_COLUMN"),
    }


# Integer GF(2) arithmetic


def bits_of(value):
    return [bit for bit in range(value.bit_length()) if (value >> bit) & 1]


def popcount(value):
    return bin(value).count("1")


def matrix_multiply(left, right):
    """Rows as integers; bit j of row i is entry (i, j)."""
    product = []
    for row in left:
        accumulated = 0
        for bit in bits_of(row):
            accumulated ^= right[bit]
        product.append(accumulated)
    return product


def matrix_power(matrix, exponent):
    result = [1 << index for index in range(len(matrix))]
    base = list(matrix)
    while exponent:
        if exponent & 1:
            result = matrix_multiply(result, base)
        base = matrix_multiply(base, base)
        exponent >>= 1
    return result


def vector_times(vector, matrix):
    accumulated = 0
    for bit in bits_of(vector):
        accumulated ^= matrix[bit]
    return accumulated


def has_full_order(matrix, width):
    """True if the matrix has multiplicative order exactly 2^width - 1."""
    period = (1 << width) - 1
    identity = [1 << index for index in range(width)]
    if matrix_power(matrix, period) != identity:
        return False
    for prime in galois.factors(period)[0]:
        if matrix_power(matrix, period // prime) == identity:
            return False
    return True


def prpg_sequence(rows, length, seed=1):
    state = seed
    outputs = []
    for _ in range(length):
        outputs.append(state & 1)
        state = sum((popcount(state & row) & 1) << index for index, row in enumerate(rows))
    return outputs


def prpg_poly(rows):
    """Characteristic polynomial by Berlekamp-Massey on the bit-0 sequence."""
    sequence = galois.GF2(np.array(prpg_sequence(rows, 4 * PRPG_WIDTH), dtype=np.uint8))
    return galois.berlekamp_massey(sequence)


def misr_matrix(poly):
    """Transition matrix of the MISR with d = 0, built from its next-state rule."""
    columns = []
    for bit in range(MISR_WIDTH):
        state = 1 << bit
        next_state = ((state << 1) & ((1 << MISR_WIDTH) - 1)) ^ (poly if state >> (MISR_WIDTH - 1) else 0)
        columns.append(next_state)
    rows = []
    for row in range(MISR_WIDTH):
        rows.append(sum(((columns[column] >> row) & 1) << column for column in range(MISR_WIDTH)))
    return rows


# Discrete logarithms in GF(2)[x] / P with plain integers, independent of the generator


def poly_int(poly):
    coefficients = poly.coeffs.tolist()
    degree = len(coefficients) - 1
    return sum(int(coefficient) << (degree - index) for index, coefficient in enumerate(coefficients))


def field_multiply(left, right, modulus, width):
    product = 0
    while right:
        if right & 1:
            product ^= left
        right >>= 1
        left <<= 1
        if (left >> width) & 1:
            left ^= modulus
    return product


def field_power(base, exponent, modulus, width):
    result = 1
    while exponent:
        if exponent & 1:
            result = field_multiply(result, base, modulus, width)
        base = field_multiply(base, base, modulus, width)
        exponent >>= 1
    return result


def field_logs(values, modulus, width):
    period = (1 << width) - 1
    primes, exponents = galois.factors(period)
    require(all(exponent == 1 for exponent in exponents), "2^64 - 1 is expected to be square-free")
    generator = 2
    residues = []
    for prime in primes:
        cofactor = period // prime
        base = field_power(generator, cofactor, modulus, width)
        baby_count = int(prime**0.5) + 1
        table = {}
        element = 1
        for exponent in range(baby_count):
            table.setdefault(element, exponent)
            element = field_multiply(element, base, modulus, width)
        stride = field_power(base, prime - baby_count % prime, modulus, width)
        found = []
        for value in values:
            current = field_power(value, cofactor, modulus, width)
            for giant in range(baby_count + 1):
                if current in table:
                    found.append((giant * baby_count + table[current]) % prime)
                    break
                current = field_multiply(current, stride, modulus, width)
            else:
                raise CheckError(f"no discrete log modulo {prime}")
        residues.append(found)
    logs = []
    for index in range(len(values)):
        logs.append(
            sum(found[index] * (period // prime) * pow(period // prime, -1, prime) for prime, found in zip(primes, residues))
            % period
        )
    return logs


def krylov_field_values(rows, masks, start_bit):
    """Coordinates of each mask in the basis v, vA, vA^2, ... with v = e(start_bit)."""
    basis = [1 << start_bit]
    for _ in range(PRPG_WIDTH - 1):
        basis.append(vector_times(basis[-1], rows))
    matrix = galois.GF2(np.array([[(vector >> bit) & 1 for bit in range(PRPG_WIDTH)] for vector in basis], dtype=np.uint8))
    inverse = np.linalg.inv(matrix)
    values = []
    for mask in masks:
        vector = galois.GF2(np.array([(mask >> bit) & 1 for bit in range(PRPG_WIDTH)], dtype=np.uint8))
        coefficients = vector @ inverse
        values.append(sum(int(bit) << index for index, bit in enumerate(coefficients)))
    return values


# Checks


def check_prpg_structure(tables):
    rows = tables["next"]
    require(len(rows) == PRPG_WIDTH, "PRPG_NEXT_MASK must have 64 rows")
    source_taps = [0] * PRPG_WIDTH
    destinations = []
    for stage, row in enumerate(rows):
        shift = 1 << ((stage + 1) % PRPG_WIDTH)
        require(row & shift, f"stage {stage} does not take stage {(stage + 1) % PRPG_WIDTH}")
        taps = bits_of(row & ~shift)
        require(len(taps) <= 2, f"stage {stage} has {len(taps)} feedback taps")
        if taps:
            destinations.append(stage)
        for source in taps:
            source_taps[source] += 1
    require(destinations, "the ring has no feedback taps")
    overloaded = [stage for stage, count in enumerate(source_taps) if count > 1]
    require(not overloaded, f"stages {overloaded} feed more than one tap")
    gaps = [
        (destinations[(index + 1) % len(destinations)] - destinations[index]) % PRPG_WIDTH or PRPG_WIDTH
        for index in range(len(destinations))
    ]
    limit = 2 * PRPG_WIDTH // len(destinations)
    require(max(gaps) <= limit, f"tap destinations bunched, largest gap {max(gaps)} > {limit}")
    return f"{len(destinations)} taps at stages {destinations}, largest destination gap {max(gaps)}"


def check_prpg_primitive(tables):
    poly = prpg_poly(tables["next"])
    require(poly.degree == PRPG_WIDTH, f"linear complexity of the sequence is {poly.degree}, not 64")
    require(poly.is_primitive(), f"{poly} is not primitive")
    return f"characteristic polynomial {poly}"


def check_prpg_period(tables):
    require(has_full_order(tables["next"], PRPG_WIDTH), "transition matrix order is not 2^64 - 1")
    return "transition matrix has order 2^64 - 1"


def check_prpg_inject(tables):
    stages = tables["inject"]
    require(len(stages) == CHANNELS, "16 injection stages expected")
    require(len(set(stages)) == CHANNELS, "injection stages are not distinct")
    require(all(0 <= stage < PRPG_WIDTH for stage in stages), "injection stage out of range")
    ordered = sorted(stages)
    gaps = [(ordered[(index + 1) % CHANNELS] - ordered[index]) % PRPG_WIDTH for index in range(CHANNELS)]
    require(max(gaps) - min(gaps) <= 1, f"injection stages unevenly spread, gaps {sorted(set(gaps))}")
    destinations = [stage for stage, row in enumerate(tables["next"]) if popcount(row) > 1]
    clash = sorted(set(stages) & set(destinations))
    require(not clash, f"injection stages {clash} are tap destinations")
    return f"stages {stages}"


def phase_masks(tables):
    return tables["cluster_masks"] + tables["shared_masks"]


def check_ps_taps(tables):
    require(len(tables["cluster_masks"]) == CLUSTER_CHAINS, "PS_CLUSTER_MASK must have 60 entries")
    require(len(tables["shared_masks"]) == SHARED_CHAINS, "PS_SHARED_MASK must have 64 entries")
    wrong = [index for index, mask in enumerate(phase_masks(tables)) if popcount(mask) != PHASE_TAPS]
    require(not wrong, f"outputs {wrong} do not have exactly 3 taps")
    fanout = [0] * PRPG_WIDTH
    for mask in phase_masks(tables):
        for bit in bits_of(mask):
            fanout[bit] += 1
    require(max(fanout) <= PHASE_FANOUT_LIMIT, f"a PRPG stage feeds {max(fanout)} outputs")
    return f"124 outputs of 3 taps, stage fan-out {min(fanout)} to {max(fanout)}"


def gf2_matrix(vectors):
    return galois.GF2(np.array([[(vector >> bit) & 1 for bit in range(PRPG_WIDTH)] for vector in vectors], dtype=np.uint8))


def check_ps_rank(tables):
    rank = np.linalg.matrix_rank(gf2_matrix(phase_masks(tables)))
    cluster_rank = np.linalg.matrix_rank(gf2_matrix(tables["cluster_masks"]))
    shared_rank = np.linalg.matrix_rank(gf2_matrix(tables["shared_masks"]))
    require(rank == PRPG_WIDTH, f"rank {rank}")
    return f"rank 64 (cluster set {cluster_rank}, shared set {shared_rank})"


def check_ps_shift_pass(tables):
    """The definition, with explicit matrix powers: mask_a * A^t != mask_b for t < 256."""
    masks = phase_masks(tables)
    transition = gf2_matrix(tables["next"])
    current = gf2_matrix(masks)
    original = {mask: index for index, mask in enumerate(masks)}
    require(len(original) == len(masks), "two outputs have the same mask")
    weights = 1 << np.arange(PRPG_WIDTH, dtype=object)
    functions = set()
    for cycle in range(SHIFT_PASS):
        if cycle:
            current = current @ transition
        packed = (np.asarray(current, dtype=object) * weights).sum(axis=1)
        for first, value in enumerate(packed):
            second = original.get(int(value))
            if second is not None and (cycle > 0 or second != first):
                raise CheckError(f"output {first} shifted by {cycle} equals output {second}")
            functions.add(int(value))
    require(len(functions) == SHIFT_PASS * len(masks), "two stimulus bits of one shift pass are the same function")
    return f"no output repeats another within a 256-cycle shift pass ({len(functions)} distinct stimulus functions)"


def step_row_vectors(vectors, taps):
    rotated = (vectors << np.uint64(1)) | (vectors >> np.uint64(PRPG_WIDTH - 1))
    for destination, source in taps:
        rotated ^= ((vectors >> np.uint64(destination)) & np.uint64(1)) << np.uint64(source)
    return rotated


def check_ps_separation(tables):
    rows = tables["next"]
    masks = phase_masks(tables)

    # brute-force orbits up to the horizon
    taps = []
    for destination, row in enumerate(rows):
        for source in bits_of(row):
            if source != (destination + 1) % PRPG_WIDTH:
                taps.append((destination, source))
    current = np.array(masks, dtype=np.uint64)
    targets = np.array(masks, dtype=np.uint64)
    for cycle in range(1, ORBIT_HORIZON):
        current = step_row_vectors(current, taps)
        hits = np.isin(current, targets)
        if hits.any():
            first = int(np.flatnonzero(hits)[0])
            raise CheckError(f"output {first} repeats another output after {cycle} cycles")

    # exact minimum from discrete logarithms
    poly = prpg_poly(rows)
    modulus = poly_int(poly)
    logs = field_logs(krylov_field_values(rows, masks, PRPG_WIDTH - 1), modulus, PRPG_WIDTH)
    period = (1 << PRPG_WIDTH) - 1
    separation, first, second = min(
        ((logs[second] - logs[first]) % period, first, second) for first, second in itertools.permutations(range(len(masks)), 2)
    )
    require(separation >= ORBIT_HORIZON, f"discrete logs give separation {separation}, below the brute-force horizon")

    # the minimum pair really is a shift by that many cycles
    shifted = vector_times(masks[first], matrix_power(rows, separation))
    require(shifted == masks[second], "the minimum pair does not match under A^t")

    # the specification quotes the same figure
    quoted = re.search(r"minimum separation over all ordered pairs of the 124 outputs is (\d+) cycles", RST_PATH.read_text())
    require(quoted, "the minimum separation is not quoted in the constant tables document")
    require(int(quoted.group(1)) == separation, f"document quotes {quoted.group(1)}, computed {separation}")
    return f"minimum separation {separation} cycles (output {first} to output {second}), none below {ORBIT_HORIZON} by brute force"


def check_misr(tables):
    require(tables["misr_width"] == MISR_WIDTH, "MISR_WIDTH must be 32")
    poly_value = tables["misr_poly"]
    require(poly_value & 1, "MISR_POLY has no constant term")
    poly = galois.Poly.Degrees([MISR_WIDTH] + bits_of(poly_value))
    require(poly.is_primitive(), f"{poly} is not primitive")
    require(has_full_order(misr_matrix(poly_value), MISR_WIDTH), "MISR transition matrix order is not 2^32 - 1")
    return f"{poly} is primitive, MISR period 2^32 - 1"


def check_compactor(tables):
    cluster = tables["cluster_columns"]
    shared = tables["shared_columns"]
    require(len(cluster) == CLUSTER_CHAINS and len(shared) == SHARED_CHAINS, "column table sizes")
    columns = cluster + shared
    require(
        all(popcount(column) == COLUMN_WEIGHT and column < (1 << COMPACTOR_OUTPUTS) for column in columns),
        "a column is not weight 3",
    )
    require(len(set(columns)) == len(columns), "columns are not distinct")
    require(not set(cluster) & set(shared), "cluster and shared columns overlap")
    for first, second in itertools.permutations(columns, 2):
        require(first & ~second, f"column {first:04x} is covered by {second:04x}")

    def usage(group):
        return [sum((column >> output) & 1 for column in group) for output in range(COMPACTOR_OUTPUTS)]

    total = usage(columns)
    require(set(total) <= {23, 24}, f"output usage {sorted(set(total))}, expected 23 or 24")
    for name, group in (("cluster", cluster), ("shared", shared)):
        counts = usage(group)
        require(max(counts) - min(counts) <= 1, f"{name} output usage {sorted(set(counts))}")
    return f"124 distinct weight-3 columns, output usage {min(total)} to {max(total)}"


def check_header(tables):
    text = HEADER_PATH.read_text()
    pairs = [
        ("PRPG_NEXT_MASK", "next"),
        ("PRPG_INJECT_STAGE", "inject"),
        ("PS_CLUSTER_MASK", "cluster_masks"),
        ("PS_SHARED_MASK", "shared_masks"),
        ("COMPACTOR_CLUSTER_COLUMN", "cluster_columns"),
        ("COMPACTOR_SHARED_COLUMN", "shared_columns"),
    ]
    for name, key in pairs:
        require(header_array(text, name) == tables[key], f"{name} differs between the package and the header")
    require(header_scalar(text, "MISR_POLY") == tables["misr_poly"], "MISR_POLY differs")
    require(header_scalar(text, "MISR_WIDTH") == tables["misr_width"], "MISR_WIDTH differs")
    return "C++ header matches the SystemVerilog package"


def check_fresh_generation(tables):
    import gen_tables

    fresh = gen_tables.render_all(gen_tables.generate())
    stale = []
    for path, text in fresh.items():
        if not path.exists() or path.read_text() != text:
            stale.append(str(path.relative_to(ROOT)))
    require(not stale, f"committed files differ from a fresh generation: {', '.join(stale)}")
    return "committed files equal a fresh generation"


CHECKS = [
    ("prpg_structure", check_prpg_structure),
    ("prpg_primitive", check_prpg_primitive),
    ("prpg_period", check_prpg_period),
    ("prpg_inject", check_prpg_inject),
    ("ps_taps", check_ps_taps),
    ("ps_rank", check_ps_rank),
    ("ps_shift_pass", check_ps_shift_pass),
    ("ps_separation", check_ps_separation),
    ("misr_primitive", check_misr),
    ("compactor_columns", check_compactor),
    ("header_match", check_header),
    ("fresh_generation", check_fresh_generation),
]


def main():
    passed = 0
    failed = 0
    try:
        tables = load_tables()
    except Exception as error:
        print(f"FAIL load_tables: {error}")
        tables = None

    for name, check in CHECKS:
        if tables is None:
            print(f"FAIL {name}: tables could not be loaded")
            failed += 1
            continue
        try:
            detail = check(tables)
        except CheckError as error:
            print(f"FAIL {name}: {error}")
            failed += 1
        except Exception:
            print(f"FAIL {name}: crashed")
            traceback.print_exc(file=sys.stdout)
            failed += 1
        else:
            print(f"PASS {name}: {detail}")
            passed += 1
        sys.stdout.flush()

    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
