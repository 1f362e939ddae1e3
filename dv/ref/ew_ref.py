# =============================================================================
# ew_ref.py
# Float64 attention reference on rounded inputs
# =============================================================================

import math

import numpy as np

PAGE_TOKENS = 16
LN2 = math.log(2.0)

MASK_NONE = 0
MASK_CAUSAL = 1
MASK_TREE = 2

# =============================================================================
# Rounding and bit patterns
# =============================================================================


# ml_dtypes is imported where a value is rounded, because its import takes
# about 2 CPU seconds and the per-test check of dumped bits rounds nothing.
def to_bf16(x):
    import ml_dtypes
    return np.asarray(x, dtype=np.float64).astype(ml_dtypes.bfloat16)


def to_fp8(x):
    import ml_dtypes
    return np.asarray(x, dtype=np.float64).astype(ml_dtypes.float8_e4m3fn)


def to_fp32(x):
    return np.asarray(x, dtype=np.float64).astype(np.float32)


def bf16_bits(x):
    import ml_dtypes
    return np.asarray(x, dtype=ml_dtypes.bfloat16).view(np.uint16)


# A BF16 pattern is the upper half of the FP32 pattern of the same value
def bits_bf16(b):
    wide = np.asarray(b, dtype=np.uint16).astype(np.uint32) << 16
    with np.errstate(invalid="ignore"):
        return wide.view(np.float32).astype(np.float64)


def fp32_bits(x):
    return int(np.asarray(x, dtype=np.float32).view(np.uint32))


def bits_fp32(b):
    return float(np.array([b], dtype=np.uint32).view(np.float32)[0])


def bf16_ulp(ref):
    """BF16 ULP at each float64 reference value, smallest normal ULP near zero."""
    ref = np.abs(np.asarray(ref, dtype=np.float64))
    small = 2.0 ** -133
    out = np.full(ref.shape, small)
    normal = ref >= 2.0 ** -126
    exp = np.floor(np.log2(ref[normal]))
    out[normal] = 2.0 ** (exp - 7)
    return out


# =============================================================================
# Masks
# =============================================================================


def first_page(length, tokens, window):
    if window is None:
        return 0
    return max(0, length - tokens - window + 1) // PAGE_TOKENS


def visibility(length, groups, tokens, mask_mode=MASK_NONE, window=None, tree=None):
    """Rows by positions 0 to L - 1, True where the row sees the position."""
    rows = groups * tokens
    pos = np.arange(length, dtype=np.int64)
    vis = np.ones((rows, length), dtype=bool)
    new0 = length - tokens
    for r in range(rows):
        i = r // groups
        query_pos = new0 + i
        if window is not None:
            vis[r, pos < query_pos - window + 1] = False
        if mask_mode != MASK_NONE:
            for j in range(tokens):
                if mask_mode == MASK_CAUSAL:
                    bit = j <= i
                else:
                    bit = (tree[i] >> j) & 1
                if not bit:
                    vis[r, new0 + j] = False
    return vis


# =============================================================================
# Attention
# =============================================================================


def attention(q, k, v, c, vis, k_scale=None, v_scale=None, chunk=8192):
    """Float64 attention in base 2.

    q is rows x D, k and v are L x D in any dtype that converts exactly to
    float64 (BF16 or FP8 decoded values). c is the softmax scale including
    log2 e. k_scale and v_scale are per-position scales (FP8) or None. Returns
    the outputs (rows x D) and the natural-log LSE per row. Rows that see
    nothing give zeros and an LSE of minus infinity.
    """
    q = np.asarray(q, dtype=np.float64)
    length = k.shape[0]
    s = np.empty((q.shape[0], length))
    for lo in range(0, length, chunk):
        hi = min(length, lo + chunk)
        s[:, lo:hi] = q @ np.asarray(k[lo:hi], dtype=np.float64).T
    s *= float(c)
    if k_scale is not None:
        s = s * np.asarray(k_scale, dtype=np.float64)[None, :]
    s = np.where(vis, s, -np.inf)
    rows = q.shape[0]
    out = np.zeros((rows, v.shape[1]))
    lse = np.full(rows, -np.inf)
    seen = vis.any(axis=1)
    if not seen.any():
        return out, lse
    mx = np.max(np.where(seen[:, None], s, 0.0), axis=1)
    p = np.where(vis, np.exp2(s - mx[:, None]), 0.0)
    total = p.sum(axis=1)
    pv = p if v_scale is None else p * np.asarray(v_scale, dtype=np.float64)[None, :]
    num = np.zeros((rows, v.shape[1]))
    used = vis.any(axis=0)
    for lo in range(0, length, chunk):
        hi = min(length, lo + chunk)
        # Zero the values no row sees, since 0 x NaN would poison the sum
        block = np.asarray(v[lo:hi], dtype=np.float64)
        block = np.where(used[lo:hi, None], block, 0.0)
        num += pv[:, lo:hi] @ block
    for r in range(rows):
        if seen[r]:
            out[r] = num[r] / total[r]
            lse[r] = LN2 * (mx[r] + math.log2(total[r]))
    return out, lse
