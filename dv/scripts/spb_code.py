# =============================================================================
# spb_code.py : profile reader, encoder and checks over GF(2^m)
# =============================================================================

import functools
from pathlib import Path

import numpy as np

HEADER_KEYS = ("name", "m", "poly", "n", "mrows", "nm", "budget", "offset", "iters",
               "punct", "encodable", "edges")
INT_KEYS = ("m", "n", "mrows", "nm", "budget", "offset", "iters", "encodable", "edges")


# -----------------------------------------------------------------------------
# Profile file
# -----------------------------------------------------------------------------
def read_prof(path):
    """Parse a .prof file. Every line must parse, or ValueError names it."""
    prof = {"path": str(path), "edges_list": []}
    lines = Path(path).read_text().splitlines()
    for number, raw in enumerate(lines, start=1):
        where = f"{path}:{number}"
        text = raw.split("#", 1)[0].strip()
        if not text:
            continue
        fields = text.split()
        key, values = fields[0], fields[1:]
        try:
            if key == "e":
                if len(values) != 4:
                    raise ValueError("edge needs COL COEF ROW_LAST LAYER_LAST")
                edge = tuple(int(value) for value in values)
                if edge[2] not in (0, 1) or edge[3] not in (0, 1):
                    raise ValueError("flags must be 0 or 1")
                prof["edges_list"].append(edge)
            elif key in prof:
                raise ValueError(f"'{key}' repeated")
            elif key == "name":
                if len(values) != 1:
                    raise ValueError("name takes one word")
                prof["name"] = values[0]
            elif key == "poly":
                if len(values) != 1:
                    raise ValueError("poly takes one value")
                prof["poly"] = int(values[0], 0)
            elif key == "punct":
                if len(values) != 4:
                    raise ValueError("punct takes four counts")
                prof["punct"] = [int(value) for value in values]
            elif key in INT_KEYS:
                if len(values) != 1:
                    raise ValueError(f"{key} takes one value")
                prof[key] = int(values[0], 0)
            else:
                raise ValueError(f"unknown key '{key}'")
        except ValueError as error:
            raise ValueError(f"{where}: {error}") from None

    missing = [key for key in HEADER_KEYS if key not in prof]
    if missing:
        raise ValueError(f"{path}: missing {', '.join(missing)}")
    if len(prof["edges_list"]) != prof["edges"]:
        raise ValueError(f"{path}: edges says {prof['edges']}, file has {len(prof['edges_list'])}")
    if prof["m"] not in (6, 8):
        raise ValueError(f"{path}: m must be 6 or 8")
    prof["q"] = 1 << prof["m"]
    prof["k"] = prof["n"] - prof["mrows"]

    # Rows and layers in decoding order
    rows, layers = [], []
    row, layer = [], []
    for col, coef, row_last, layer_last in prof["edges_list"]:
        row.append((col, coef))
        if layer_last and not row_last:
            raise ValueError(f"{path}: layer ends inside a row")
        if row_last:
            layer.append(len(rows))
            rows.append(row)
            row = []
            if layer_last:
                layers.append(layer)
                layer = []
    if row or layer:
        raise ValueError(f"{path}: last edge does not close its row and layer")
    if len(rows) != prof["mrows"]:
        raise ValueError(f"{path}: mrows says {prof['mrows']}, edges form {len(rows)} rows")
    prof["rows"] = rows
    prof["layers"] = layers
    return prof


# -----------------------------------------------------------------------------
# Field
# -----------------------------------------------------------------------------
@functools.lru_cache(maxsize=None)
def field(m, poly):
    import galois
    return galois.GF(2 ** m, irreducible_poly=poly)


def gf(prof):
    return field(prof["m"], prof["poly"])


@functools.lru_cache(maxsize=None)
def _tables(m, poly):
    GF = field(m, poly)
    q = 1 << m
    elements = GF(np.arange(q))
    mul = np.array(np.multiply.outer(elements, elements), dtype=np.int64).astype(np.uint8)
    inv = np.zeros(q, dtype=np.uint8)
    inv[1:] = np.array(np.reciprocal(elements[1:]), dtype=np.uint8)
    return mul, inv


def tables(prof):
    """Multiplication table (q x q) and inverse table (q) as uint8 arrays."""
    return _tables(prof["m"], prof["poly"])


def to_H(prof):
    GF = gf(prof)
    H = np.zeros((prof["mrows"], prof["n"]), dtype=np.int64)
    for index, row in enumerate(prof["rows"]):
        for col, coef in row:
            H[index, col] = coef
    return GF(H)


# -----------------------------------------------------------------------------
# Encoder
# -----------------------------------------------------------------------------
def pivots(prof):
    """Pivot row of every parity column, or ValueError when not encodable."""
    kcols = prof["k"]
    owner = {}
    for index, row in enumerate(prof["rows"]):
        parity = [col for col, _ in row if col >= kcols]
        if not parity:
            raise ValueError(f"row {index} has no parity column")
        top = max(parity)
        if parity.count(top) != 1:
            raise ValueError(f"row {index} repeats column {top}")
        if top in owner:
            raise ValueError(f"column {top} is the pivot of rows {owner[top]} and {index}")
        owner[top] = index
    if sorted(owner) != list(range(kcols, prof["n"])):
        raise ValueError("pivots do not cover every parity column")
    return [owner[col] for col in range(kcols, prof["n"])]


def encode(prof, info_symbols):
    """Systematic codeword(s) by solving each parity column from its pivot row.

    info_symbols has shape (K,) or (F, K); the result has N in place of K."""
    info = np.asarray(info_symbols, dtype=np.int64)
    single = info.ndim == 1
    info = np.atleast_2d(info)
    kcols, n = prof["k"], prof["n"]
    if info.shape[1] != kcols:
        raise ValueError(f"expected {kcols} info symbols, got {info.shape[1]}")
    if info.min(initial=0) < 0 or info.max(initial=0) >= prof["q"]:
        raise ValueError("info symbol out of range")

    mul, inv = tables(prof)
    word = np.zeros((info.shape[0], n), dtype=np.uint8)
    word[:, :kcols] = info
    for offset, index in enumerate(pivots(prof)):
        col = kcols + offset
        total = np.zeros(info.shape[0], dtype=np.uint8)
        pivot_coef = None
        for other, coef in prof["rows"][index]:
            if other == col:
                pivot_coef = coef
            else:
                total ^= mul[coef, word[:, other]]
        word[:, col] = mul[inv[pivot_coef], total]
    return word[0] if single else word


def syndrome(prof, codewords):
    """Row syndromes (F, M) of symbol words (F, N), in decoding order."""
    word = np.atleast_2d(np.asarray(codewords, dtype=np.int64))
    mul, _ = tables(prof)
    out = np.zeros((word.shape[0], prof["mrows"]), dtype=np.uint8)
    for index, row in enumerate(prof["rows"]):
        for col, coef in row:
            out[:, index] ^= mul[coef, word[:, col]]
    return out


def check(prof, codeword):
    """True when H c = 0 over GF(2^m), computed with galois."""
    GF = gf(prof)
    word = GF(np.asarray(codeword, dtype=np.int64))
    return not np.any(to_H(prof) @ word)


# -----------------------------------------------------------------------------
# Codewords of any profile
# -----------------------------------------------------------------------------
@functools.lru_cache(maxsize=None)
def _null_space(m, poly, n, mrows, edges):
    GF = field(m, poly)
    H = np.zeros((mrows, n), dtype=np.int64)
    row = 0
    for col, coef, row_last, _ in edges:
        H[row, col] = coef
        row += row_last
    return GF(H).null_space()


def null_space(prof):
    """Basis of the code (one codeword a row) over GF(2^m), by galois."""
    return _null_space(prof["m"], prof["poly"], prof["n"], prof["mrows"], tuple(prof["edges_list"]))


def random_codeword(prof, seed):
    """Non-zero random codeword (N symbols) drawn from the null space of H,
    so that profiles without a pivot structure can be decoded too."""
    basis = null_space(prof)
    if basis.shape[0] == 0:
        raise ValueError(f"{prof['name']}: H has only the zero codeword")
    GF = gf(prof)
    rng = np.random.default_rng(seed)
    while True:
        weights = GF(rng.integers(0, prof["q"], size=basis.shape[0]))
        word = np.array(weights @ basis, dtype=np.uint8)
        if np.any(word):
            return word


# -----------------------------------------------------------------------------
# Bits, puncturing
# -----------------------------------------------------------------------------
def bits_from_symbols(symbols, m):
    """Bit j*m+i is bit i of symbol j."""
    symbols = np.asarray(symbols, dtype=np.int64)
    bits = (symbols[..., :, None] >> np.arange(m)) & 1
    return bits.reshape(symbols.shape[:-1] + (symbols.shape[-1] * m,)).astype(np.uint8)


def symbols_from_bits(bits, m):
    bits = np.asarray(bits, dtype=np.int64)
    if bits.shape[-1] % m:
        raise ValueError("bit count is not a multiple of m")
    grouped = bits.reshape(bits.shape[:-1] + (bits.shape[-1] // m, m))
    return (grouped << np.arange(m)).sum(axis=-1)


def punctured_columns(prof, rv):
    count = prof["punct"][rv]
    return range(prof["k"], prof["k"] + count)


def _kept_bits(prof, rv):
    m = prof["m"]
    mask = np.ones(prof["n"] * m, dtype=bool)
    for col in punctured_columns(prof, rv):
        mask[col * m:(col + 1) * m] = False
    return mask


def puncture(prof, codeword_bits, rv):
    """Transmitted bits: the codeword less parity columns K..K+P(rv)-1."""
    bits = np.asarray(codeword_bits)
    return bits[..., _kept_bits(prof, rv)]


def depuncture(prof, llrs, rv):
    """Codeword-order LLRs with zeros at the punctured positions."""
    llrs = np.asarray(llrs)
    mask = _kept_bits(prof, rv)
    if llrs.shape[-1] != int(mask.sum()):
        raise ValueError(f"expected {int(mask.sum())} LLRs for RV {rv}, got {llrs.shape[-1]}")
    out = np.zeros(llrs.shape[:-1] + (mask.size,), dtype=llrs.dtype)
    out[..., mask] = llrs
    return out
