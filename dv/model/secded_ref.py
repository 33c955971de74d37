#!/usr/bin/env python3
"""NumPy reference of the Oriole-NoC SECDED code (document "Flit, SECDED code and link", section
"SECDED code").

Builds the parity-check matrix H from the specification text, checks the properties the
specification claims for it, and writes the vector files that the SECDED test compares the
encoder and decoder against. It never reads the RTL.

Specification, restated as implemented here:
  * k data bits, r check bits: the smallest r with 2^(r-1) >= k + r.
  * codeword c = {chk[r-1:0], data[k-1:0]}: bit i < k is data bit i, bit k + j is check bit j.
  * H has r rows and k + r columns. Check bit j has the unit column e_j. Data bit i takes the
    i-th r-bit value of odd population count >= 3, listed by population count, then value.
  * chk[j] = XOR over i of data[i] AND H[j][i]; syndrome s = H c over GF(2).
  * s == 0: no error. s equal to column t: flip bit t, flag single. Any other s: flag double,
    codeword and data passed through uncorrected.

Usage: secded_ref.py OUT_DIR DATA_W [DATA_W ...]
Writes OUT_DIR/secded_<DATA_W>.vec for each width (format in write_vectors), prints the
property checks, and exits nonzero if any property fails.
"""

import itertools
import sys

import numpy as np

SEED = 20261218  # fixed seed of the random data words
NUM_RANDOM = 4096  # random data words for widths above EXHAUSTIVE_MAX_W
EXHAUSTIVE_MAX_W = 16  # widths up to this get every data word
NUM_RANDOM_ERR_WORDS = 5  # random codewords that get every single and double error


def check_bits(k):
    """Smallest r with 2^(r-1) >= k + r."""
    r = 2
    while (1 << (r - 1)) < k + r:
        r += 1
    return r


def popcount(value):
    return bin(value).count("1")


def build_h(k):
    """Parity-check matrix H (r x (k + r), uint8) and its columns as integers."""
    r = check_bits(k)
    data_cols = sorted(
        (v for v in range(1 << r) if popcount(v) % 2 == 1 and popcount(v) >= 3),
        key=lambda v: (popcount(v), v),
    )
    if len(data_cols) < k:
        raise ValueError(f"k={k}: only {len(data_cols)} odd-weight columns for r={r}")
    cols = data_cols[:k] + [1 << j for j in range(r)]
    h = np.zeros((r, k + r), dtype=np.uint8)
    for i, col in enumerate(cols):
        for j in range(r):
            h[j, i] = (col >> j) & 1
    return h, np.array(cols, dtype=np.int64)


def bits_to_int(bits):
    return sum(int(b) << i for i, b in enumerate(bits))


def int_to_bits(value, width):
    return np.array([(value >> i) & 1 for i in range(width)], dtype=np.uint8)


def encode(h, data_bits):
    """Codeword bits (data first, then check bits) of one data word."""
    r, n = h.shape
    k = n - r
    chk = (h[:, :k].astype(np.int64) @ data_bits.astype(np.int64)) % 2
    return np.concatenate([data_bits, chk.astype(np.uint8)])


def syndrome(h, cw_bits):
    s = (h.astype(np.int64) @ cw_bits.astype(np.int64)) % 2
    return bits_to_int(s)


def decode(h, cols, cw_bits):
    """(syndrome, corrected codeword bits, single, double) per the specification."""
    s = syndrome(h, cw_bits)
    out = cw_bits.copy()
    if s == 0:
        return s, out, 0, 0
    match = np.nonzero(cols == s)[0]
    if match.size == 1:
        out[match[0]] ^= 1
        return s, out, 1, 0
    return s, out, 0, 1


def gf2_rank(mat):
    m = mat.copy() % 2
    rank = 0
    rows, cols = m.shape
    for c in range(cols):
        pivot = next((i for i in range(rank, rows) if m[i, c]), None)
        if pivot is None:
            continue
        m[[rank, pivot]] = m[[pivot, rank]]
        for i in range(rows):
            if i != rank and m[i, c]:
                m[i] ^= m[rank]
        rank += 1
    return rank


def check_properties(k, h, cols):
    """The properties the specification claims, each printed; returns the failures."""
    r, n = h.shape
    failures = []

    def claim(name, ok):
        print(f"  {'ok  ' if ok else 'FAIL'} ({n},{k}) {name}")
        if not ok:
            failures.append(name)

    claim(f"r = {r} is the smallest with 2^(r-1) >= k + r",
          (1 << (r - 1)) >= k + r and (r == 2 or (1 << (r - 2)) < k + r - 1))
    weights = h.sum(axis=0)
    claim("every column has odd weight", bool(np.all(weights % 2 == 1)))
    claim("data columns have weight >= 3", bool(np.all(weights[:k] >= 3)))
    claim("check-bit columns are unit vectors e_j",
          all(cols[k + j] == (1 << j) for j in range(r)))
    claim("columns are distinct and nonzero",
          len(set(cols.tolist())) == n and bool(np.all(cols != 0)))
    order = [(popcount(int(v)), int(v)) for v in cols[:k]]
    claim("data columns ordered by population count, then value", order == sorted(order))
    claim("H has full rank r over GF(2)", gf2_rank(h) == r)

    # Exhaustive over the single and double error sets. Singles: the syndrome of an error in
    # bit t is column t, so all n syndromes are nonzero and distinct (every single corrected).
    # Doubles: the syndrome of bits a, b is col_a XOR col_b; it must be nonzero (no weight-2
    # codeword) and match no column (no weight-3 codeword: no miscorrection). Together the
    # minimum distance is at least 4.
    col_set = set(cols.tolist())
    single_syn = cols.tolist()
    claim(f"all {n} single-bit syndromes nonzero and distinct",
          len(set(single_syn)) == n and 0 not in single_syn)
    pairs = list(itertools.combinations(range(n), 2))
    pair_syn = [int(cols[a] ^ cols[b]) for a, b in pairs]
    claim(f"all {len(pairs)} double-bit syndromes nonzero",
          all(s != 0 for s in pair_syn))
    claim(f"no double-bit syndrome equals a column ({len(pairs)} pairs)",
          all(s not in col_set for s in pair_syn))
    # Distance exactly 4: two distinct pairs with the same syndrome make a weight-4 codeword.
    seen = {}
    weight4 = None
    for (a, b), s in zip(pairs, pair_syn):
        if s in seen and not set(seen[s]) & {a, b}:
            weight4 = sorted(seen[s] + (a, b))
            break
        seen.setdefault(s, (a, b))
    if weight4 is not None:
        cw = np.zeros(n, dtype=np.uint8)
        cw[weight4] = 1
        claim(f"minimum distance is 4 (weight-4 codeword on bits {weight4})",
              syndrome(h, cw) == 0)
    else:
        claim("minimum distance is 4 (a weight-4 codeword exists)", False)
    return failures


def hex_w(value, width):
    return f"{value:0{(width + 3) // 4}x}"


def write_vectors(path, k, h, cols):
    """Vector file, one vector per line, hexadecimal fields:
         H k r n_enc n_single n_double           header, first line
         E data cw                               encode; cw decodes clean to data
         S base cw_in syndrome cw_out data_out single double   single-bit error of base
         D base cw_in syndrome cw_out data_out single double   double-bit error of base
       base is the error-free codeword; cw_in = base with the error applied.
    """
    r, n = h.shape
    rng = np.random.default_rng(SEED + k)
    words = [0, (1 << k) - 1]
    words += [1 << i for i in range(k)]  # walking ones
    words += [((1 << k) - 1) ^ (1 << i) for i in range(k)]  # walking zeros
    if k <= EXHAUSTIVE_MAX_W:
        words += list(range(1 << k))
    else:
        words += [bits_to_int(rng.integers(0, 2, k)) for _ in range(NUM_RANDOM)]

    alt = sum(1 << i for i in range(0, k, 2))
    err_words = [0, (1 << k) - 1, alt, ((1 << k) - 1) ^ alt]
    err_words += [bits_to_int(rng.integers(0, 2, k)) for _ in range(NUM_RANDOM_ERR_WORDS)]

    enc_lines = []
    for w in words:
        cw = bits_to_int(encode(h, int_to_bits(w, k)))
        enc_lines.append(f"E {hex_w(w, k)} {hex_w(cw, n)}")

    err_lines = {"S": [], "D": []}
    for w in err_words:
        base_bits = encode(h, int_to_bits(w, k))
        base = bits_to_int(base_bits)
        positions = [(t,) for t in range(n)] + list(itertools.combinations(range(n), 2))
        for pos in positions:
            bad = base_bits.copy()
            bad[list(pos)] ^= 1
            s, out, single, double = decode(h, cols, bad)
            kind = "S" if len(pos) == 1 else "D"
            # The specification's outcome for each class, checked here before it is written.
            if kind == "S":
                assert single == 1 and double == 0 and bits_to_int(out) == base
            else:
                assert single == 0 and double == 1 and bits_to_int(out) == bits_to_int(bad)
            out_int = bits_to_int(out)
            err_lines[kind].append(
                f"{kind} {hex_w(base, n)} {hex_w(bits_to_int(bad), n)} {hex_w(s, r)} "
                f"{hex_w(out_int, n)} {hex_w(out_int & ((1 << k) - 1), k)} {single} {double}")

    with open(path, "w", encoding="ascii") as f:
        f.write(f"H {k:x} {r:x} {len(enc_lines):x} {len(err_lines['S']):x} "
                f"{len(err_lines['D']):x}\n")
        for line in enc_lines + err_lines["S"] + err_lines["D"]:
            f.write(line + "\n")
    print(f"  wrote {path}: {len(enc_lines)} encode, {len(err_lines['S'])} single, "
          f"{len(err_lines['D'])} double vectors ({len(err_words)} codewords x all "
          f"{n} single and {n * (n - 1) // 2} double error positions)")


def main(argv):
    if len(argv) < 3:
        print(__doc__)
        return 2
    out_dir = argv[1]
    failures = []
    for arg in argv[2:]:
        k = int(arg)
        h, cols = build_h(k)
        print(f"SECDED ({k + h.shape[0]},{k}):")
        failures += check_properties(k, h, cols)
        write_vectors(f"{out_dir}/secded_{k}.vec", k, h, cols)
    if failures:
        print(f"FAIL: {len(failures)} property checks failed")
        return 1
    print("all property checks passed")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv))
