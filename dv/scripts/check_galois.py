#!/usr/bin/env python3
# ============================================================================
# check_galois.py : polynomial, ring, MISR and phase-shifter checks
# ============================================================================

import argparse
import ctypes
import itertools
import math
import re
import sys

try:
    import galois
    import numpy as np
except ImportError as error:  # the checks below cannot run without them
    galois = None
    IMPORT_ERROR = str(error)

WIDE_WORDS = 4
BUILDS = [(24, 8), (24, 1024), (64, 256), (128, 8), (128, 1024)]
SEP_TABLE = {(24, 8): 9, (24, 1024): 2, (64, 256): 23, (128, 8): 113, (128, 1024): 55}
WINDOW = 4096

results = {"passed": 0, "failed": 0}


def report(ok, text):
    print(("PASS " if ok else "FAIL ") + text)
    results["passed" if ok else "failed"] += 1
    return ok


# ----------------------------------------------------------------------------
# Polynomials
# ----------------------------------------------------------------------------

def read_table(path):
    rows = {}
    pattern = re.compile(r"^\s*(\d+):\s*return\s+128'h([0-9a-fA-F]+);")
    with open(path) as handle:
        for line in handle:
            match = pattern.match(line)
            if match:
                rows[int(match.group(1))] = int(match.group(2), 16)
    return rows


def poly_of_mask(mask, width):
    """POLY[i] is the coefficient of x^(W-1-i)."""
    degrees = [width] + [width - 1 - i for i in range(width) if (mask >> i) & 1]
    return galois.Poly.Degrees(degrees)


def mask_of_degrees(degrees, width):
    mask = 0
    for degree in degrees:
        if degree < width:
            mask |= 1 << (width - 1 - degree)
    return mask


def poly_mod(a, b):
    """Remainder of GF(2)[x] polynomials held as integers (bit k is x^k)."""
    top = b.bit_length()
    while a.bit_length() >= top:
        a ^= b << (a.bit_length() - top)
    return a


def poly_gcd(a, b):
    while b:
        a, b = b, poly_mod(a, b)
    return a


def has_small_factor(value):
    """Ben-Or: a factor of degree i divides x^(2^i) - x. A nontrivial gcd
    proves the polynomial reducible, so only the others go to galois."""
    degree = value.bit_length() - 1
    power = 2
    for _ in range(degree // 2):
        square = 0
        for bit in range(power.bit_length()):
            if (power >> bit) & 1:
                square |= 1 << (2 * bit)
        power = poly_mod(square, value)
        if poly_gcd(value, power ^ 2) != 1:
            return True
    return False


def is_primitive_candidate(degrees):
    value = sum(1 << d for d in degrees)
    if has_small_factor(value):
        return False
    poly = galois.Poly.Degrees(list(degrees))
    return poly.is_irreducible() and poly.is_primitive()


def sorted_middles(width, count):
    """Descending degree tuples in increasing integer order of the poly."""
    def walk(prefix_limit, count):
        if count == 0:
            yield ()
            return
        for top in range(count, prefix_limit):
            for rest in walk(top, count - 1):
                yield (top,) + rest
    yield from walk(width, count)


def rule_poly(width):
    """Degrees of the primitive polynomial with the fewest terms, smallest as
    an integer (highest degree first)."""
    # A primitive trinomial's reciprocal is primitive, so the smallest one
    # has its middle term at or below width/2.
    for a in range(1, width // 2 + 1):
        if is_primitive_candidate((width, a, 0)):
            return (width, a, 0)
    for terms in (5, 7):
        for middle in sorted_middles(width, terms - 2):
            if is_primitive_candidate((width, *middle, 0)):
                return (width, *middle, 0)
    return None


def check_table(path):
    try:
        table = read_table(path)
    except OSError as error:
        report(False, f"polynomial table {path}: {error}")
        return None
    widths = list(range(16, 129))
    missing = [w for w in widths if w not in table]
    report(not missing, f"polynomial table holds widths 16 to 128 ({len(table)} rows)")

    bad_primitive = [w for w in widths
                     if w in table and not poly_of_mask(table[w], w).is_primitive()]
    report(not bad_primitive,
           "every table entry is primitive (galois.Poly.is_primitive)"
           + (f", failing widths {bad_primitive}" if bad_primitive else ""))

    mismatch = []
    for w in widths:
        expect = rule_poly(w)
        if expect is None or w not in table or mask_of_degrees(expect[1:], w) != table[w]:
            mismatch.append(w)
    report(not mismatch,
           "every entry is the smallest primitive polynomial with the fewest terms"
           + (f", mismatching widths {mismatch}" if mismatch else ""))
    return table


# ----------------------------------------------------------------------------
# Model library
# ----------------------------------------------------------------------------

Wide = ctypes.c_uint32 * WIDE_WORDS


def load_model(path):
    lib = ctypes.CDLL(path)
    lib.amb_ring_step.argtypes = [ctypes.c_int, Wide, Wide, ctypes.c_void_p]
    lib.amb_misr_step.argtypes = [ctypes.c_int, Wide, Wide, ctypes.c_void_p]
    lib.amb_default_poly.argtypes = [ctypes.c_int, Wide]
    lib.amb_ps_taps.argtypes = [ctypes.c_int, ctypes.c_int, ctypes.c_int,
                                ctypes.POINTER(ctypes.c_int)]
    lib.amb_ps_min_separation.argtypes = [ctypes.c_int, ctypes.c_int, Wide, ctypes.c_int,
                                          ctypes.POINTER(ctypes.c_int),
                                          ctypes.POINTER(ctypes.c_int)]
    return lib


def to_wide(value):
    return Wide(*[(value >> (32 * i)) & 0xFFFFFFFF for i in range(WIDE_WORDS)])


def from_wide(wide):
    return sum(int(wide[i]) << (32 * i) for i in range(WIDE_WORDS))


def reverse_bits(value, width):
    return int(format(value, f"0{width}b")[::-1], 2)


def field_of(mask, width):
    return galois.GF(2**width, irreducible_poly=poly_of_mask(mask, width),
                     primitive_element=2, verify=False)


# ----------------------------------------------------------------------------
# Ring and MISR sequences
# ----------------------------------------------------------------------------

def powers_of(field, base, count):
    """base^0 to base^(count-1), doubling the list each round."""
    powers = field([1, int(base)])
    while len(powers) < count:
        powers = np.concatenate([powers, powers * (base ** len(powers))])
    return field(powers[:count])


def check_sequences(lib, table, rng, steps=300):
    # The state r maps to a = sum r[i] x^(W-1-i), and one step multiplies a
    # by x in GF(2)[x]/f(x). A MISR step also adds the reversed slice, so
    # m_t = x^t * sum over s < t of slice_s * x^-(s+1).
    for width in (16, 24, 64, 128):
        field = field_of(table[width], width)
        powers = powers_of(field, field(2), steps + 1)
        inverse_powers = powers_of(field, field(2) ** -1, steps + 1)
        poly = Wide()
        lib.amb_default_poly(width, poly)

        state_value = int(rng.integers(1, 2**min(width, 62))) | (1 << (width - 1))
        state = to_wide(state_value)
        expect = plain_ints(field(reverse_bits(state_value, width)) * powers[1:])
        ring_ok = from_wide(poly) == table[width]
        for t in range(steps):
            lib.amb_ring_step(width, poly, state, None)
            ring_ok = ring_ok and reverse_bits(from_wide(state), width) == expect[t]
        report(ring_ok, f"ring W={width}: {steps} steps equal multiplication by x mod f")

        slices = [int.from_bytes(rng.bytes(16), "little") & ((1 << width) - 1)
                  for _ in range(steps)]
        scaled = field([reverse_bits(v, width) for v in slices]) * inverse_powers[1:]
        partial = np.add.accumulate(scaled)
        expect = plain_ints(partial * powers[1:])
        misr = to_wide(0)
        misr_ok = True
        for t in range(steps):
            slice_wide = to_wide(slices[t])
            lib.amb_misr_step(width, poly, misr, ctypes.cast(slice_wide, ctypes.c_void_p))
            misr_ok = misr_ok and reverse_bits(from_wide(misr), width) == expect[t]
        report(misr_ok, f"MISR W={width}: {steps} steps equal x*m + slice mod f")


# ----------------------------------------------------------------------------
# Phase shifter
# ----------------------------------------------------------------------------

def ps_taps(width, chains):
    """Tap cells of every output, from the phase-shifter rule."""
    outputs = 2 * chains
    t = next(t for t in (3, 5, 7) if math.comb(width - 8, t - 1) >= outputs)
    m = next(m for m in itertools.count(t - 1) if math.comb(m, t - 1) >= outputs)
    span = m + 7
    shapes = {}
    for offsets in itertools.combinations(range(1, m + 1), t - 1):
        rank = sum(math.comb(o - 1, i + 1) for i, o in enumerate(offsets))
        if rank < outputs:
            shapes[rank] = offsets
    quads = 4 * (chains // 4)
    taps = []
    for j in range(outputs):
        chain = j // 2
        if j % 2 == 0:
            cls = 7
        else:
            cls = chain % 4 if chain < quads else 4 + chain - quads
        offsets = shapes[j]
        slots = (span - cls - offsets[-1]) // 8 + 1
        top = span - cls - 8 * (chain % slots)
        base = top - offsets[-1]
        taps.append([base] + [base + o for o in offsets])
    return taps


def check_ps_taps(lib, width, chains, taps):
    cells = (ctypes.c_int * 7)()
    same = True
    for j, expect in enumerate(taps):
        count = lib.amb_ps_taps(width, chains, j, cells)
        same = same and count == len(expect) and list(cells[:count]) == expect
    report(same, f"model taps PRPG_W={width} CHAINS={chains} equal the rule ({2 * chains} outputs)")


def check_ps_rank(width, chains, taps):
    gf2 = galois.GF2
    vectors = np.zeros((2 * chains, width), dtype=int)
    for j, cells in enumerate(taps):
        for cell in cells:
            vectors[j, cell] ^= 1
    lowest = 5
    for c in range(chains):
        rows = [2 * c] + [2 * ((c + i) % chains) + 1 for i in range(4)]
        rank = np.linalg.matrix_rank(gf2(vectors[rows]))
        lowest = min(lowest, int(rank))
    report(lowest == 5,
           f"phase-shifter rank PRPG_W={width} CHAINS={chains}: lowest window rank {lowest} of 5")
    return vectors


def trace_of(values, width):
    """Tr(a) = a + a^2 + a^4 + ... + a^(2^(W-1)), elementwise."""
    total = values.copy()
    square = values.copy()
    for _ in range(width - 1):
        square = square * square
        total = total + square
    return np.array([int(v) for v in total], dtype=int)


def output_elements(field, width, vectors):
    """beta_j with output_j = Tr(beta_j * a) for the state element a."""
    gf2 = galois.GF2
    x = field(2)
    powers = [1]
    for _ in range(2 * width - 2):
        powers.append(int(field(powers[-1]) * x))
    trace_bits = trace_of(field(powers), width)
    matrix = gf2(np.array([[trace_bits[k + l] for l in range(width)] for k in range(width)]))
    inverse = np.linalg.inv(matrix)

    # cell i of the ring carries the coefficient of x^(W-1-i)
    functionals = gf2(vectors[:, ::-1].copy())
    coefficients = (inverse @ functionals.T).T
    rows = coefficients.view(np.ndarray)
    betas = [sum(int(b) << l for l, b in enumerate(row)) for row in rows]
    return field(betas)


def check_trace_map(field, width, vectors, betas, rng):
    direct, products = [], []
    for _ in range(8):
        state = int.from_bytes(rng.bytes(16), "little") & ((1 << width) - 1)
        element = field(reverse_bits(state, width))
        bits = np.array([(state >> i) & 1 for i in range(width)])
        for j in rng.integers(0, len(vectors), 16):
            direct.append(int(np.dot(vectors[j], bits)) & 1)
            products.append(int(betas[j] * element))
    return list(trace_of(field(products), width)) == direct


def plain_ints(values):
    return [int(v) for v in values.view(np.ndarray).tolist()]


def window_separation(field, betas, window):
    """Smallest d in 1..window with beta_j * x^d = beta_i, i != j, by baby
    steps beta_i * x^-b and giant steps beta_j * x^(g*step)."""
    step = int(math.isqrt(window - 1)) + 1
    x = field(2)
    inverse_x = x ** -1
    lookup = {}
    current = betas.copy()
    for b in range(step):
        for i, value in enumerate(plain_ints(current)):
            lookup.setdefault(value, []).append((i, b))
        current = current * inverse_x
    best = None
    giant = x ** step
    current = betas.copy()
    for g in range(step + 1):
        for j, value in enumerate(plain_ints(current)):
            for i, b in lookup.get(value, ()):
                d = g * step + b
                if i != j and 1 <= d <= window and (best is None or d < best[0]):
                    best = (d, j, i)
        current = current * giant
    return best


def exact_separation(betas, order):
    """Smallest phase difference over the whole period, by discrete logs."""
    logs = sorted((int(v), j) for j, v in enumerate(np.log(betas)))
    best = None
    for (a, ja), (b, jb) in zip(logs, logs[1:] + [(logs[0][0] + order, logs[0][1])]):
        gap = b - a
        if best is None or gap < best[0]:
            best = (gap, ja, jb)
    return best


def check_separation(lib, table, width, chains, vectors, rng):
    field = field_of(table[width], width)
    betas = output_elements(field, width, vectors)
    report(check_trace_map(field, width, vectors, betas, rng),
           f"trace map PRPG_W={width} CHAINS={chains}: output_j = Tr(beta_j a) on random states")
    sep = SEP_TABLE[(width, chains)]
    found = window_separation(field, betas, WINDOW)
    measured = found[0] if found else 0

    poly = Wide()
    lib.amb_default_poly(width, poly)
    model = lib.amb_ps_min_separation(width, chains, poly, WINDOW, None, None)

    text = f"{measured}" if measured else f"none within {WINDOW}"
    report((measured == 0 or measured > sep) and model == measured,
           f"separation PRPG_W={width} CHAINS={chains}: galois {text}, model "
           f"{model if model else 'none'}, SEP={sep}")

    if width <= 24:
        exact = exact_separation(betas, 2**width - 1)
        report(exact[0] > sep and (exact[0] > WINDOW or exact[0] == measured),
               f"separation PRPG_W={width} CHAINS={chains} over the whole period "
               f"(discrete logs): {exact[0]} between outputs {exact[1]} and {exact[2]}")


# ----------------------------------------------------------------------------
# Main
# ----------------------------------------------------------------------------

def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--lib", required=True, help="model shared library")
    parser.add_argument("--table", required=True, help="amb_poly_table.svh")
    args = parser.parse_args()

    if galois is None:
        report(False, f"galois and numpy import: {IMPORT_ERROR}")
    else:
        report(galois.__version__ == "0.4.12", f"galois version {galois.__version__}")
        table = check_table(args.table)
        try:
            lib = load_model(args.lib)
        except OSError as error:
            lib = None
            report(False, f"model library {args.lib}: {error}")
        rng = np.random.default_rng(2024)
        if table and lib:
            check_sequences(lib, table, rng)
            for width, chains in BUILDS:
                taps = ps_taps(width, chains)
                check_ps_taps(lib, width, chains, taps)
                vectors = check_ps_rank(width, chains, taps)
                check_separation(lib, table, width, chains, vectors, rng)

    print(f"{results['passed']} passed, {results['failed']} failed")
    return 1 if results["failed"] or not results["passed"] else 0


if __name__ == "__main__":
    sys.exit(main())
