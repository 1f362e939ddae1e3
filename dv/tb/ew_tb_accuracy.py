#!/usr/bin/env python3
# =============================================================================
# ew_tb_accuracy.py
# Engine outputs against float64 attention, in BF16 ULPs
# =============================================================================

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "ref"))
import ew_ref as ref  # noqa: E402

WITHIN_ONE_MIN = 0.999
MAX_ULP = 4.0

# =============================================================================
# Dump parsing
# =============================================================================


def rows_bf16(rows):
    """Rows of hex 64-byte lines, each line most significant byte first, to float64.

    Every row of one command has the same number of lines, so all of them are
    decoded in one pass.
    """
    if not rows:
        return {}
    keys = list(rows)
    text = "".join("".join(rows[key]) for key in keys)
    lines = np.frombuffer(bytes.fromhex(text), dtype=np.uint8).reshape(-1, 64)[:, ::-1]
    values = ref.bits_bf16(np.ascontiguousarray(lines).view("<u2")).reshape(len(keys), -1)
    return dict(zip(keys, values))


def read_dump(path):
    cmds = []
    cmd = None
    with open(path) as f:
        for number, line in enumerate(f, 1):
            parts = line.split()
            if not parts:
                continue
            kind = parts[0]
            if kind == "cmd":
                tag, groups, tokens, dim, length, mask, win_en, window = map(int, parts[1:9])
                tree = int(parts[9], 16)
                cmd = {
                    "tag": tag, "groups": groups, "tokens": tokens, "dim": dim,
                    "len": length, "mask": mask, "window": window if win_en else None,
                    "tree": [(tree >> (8 * i)) & 0xFF for i in range(8)],
                    "c": ref.bits_fp32(int(parts[10], 16)),
                    "q": {}, "k": {}, "v": {}, "o": {}, "lse": {},
                }
            elif kind in ("q", "k", "v", "o"):
                if len(parts) - 2 != cmd["dim"] // 32 or any(len(h) != 128 for h in parts[2:]):
                    raise ValueError(f"{path}:{number}: unparsed line")
                cmd[kind][int(parts[1])] = parts[2:]
            elif kind == "lse":
                cmd["lse"][int(parts[1])] = ref.bits_fp32(int(parts[2], 16))
            elif kind == "end":
                for key in ("q", "k", "v", "o"):
                    cmd[key] = rows_bf16(cmd[key])
                cmds.append(cmd)
                cmd = None
            else:
                raise ValueError(f"{path}:{number}: unparsed line")
    if cmd is not None:
        raise ValueError(f"{path}: last command has no end line")
    return cmds


# =============================================================================
# Comparison
# =============================================================================


def inputs(cmd):
    """Queries, keys and values as float64, with zeros where no row looks."""
    rows = cmd["groups"] * cmd["tokens"]
    dim = cmd["dim"]
    length = cmd["len"]
    q = np.array([cmd["q"][r] for r in range(rows)])
    k = np.zeros((length, dim))
    v = np.zeros((length, dim))
    for pos, row in cmd["k"].items():
        k[pos] = row
    for pos, row in cmd["v"].items():
        v[pos] = row

    vis = ref.visibility(length, cmd["groups"], cmd["tokens"], cmd["mask"], cmd["window"],
                         cmd["tree"])
    dumped = np.zeros(length, dtype=bool)
    dumped[list(cmd["k"].keys())] = True
    if (vis & ~dumped[None, :]).any():
        raise ValueError(f"tag {cmd['tag']}: a visible position was not dumped")

    # Positions no row sees may hold poison values
    unseen = ~vis.any(axis=0)
    k[unseen] = 0.0
    v[unseen] = 0.0
    return q, k, v, vis


# =============================================================================
# Model rerun
# =============================================================================


def model_run(lib, cmd):
    """Outputs and LSE of the dumped command run again through the model.

    FP8 commands are dumped dequantized, so they run as BF16 commands. With
    the power-of-two scales of a dumped FP8 command the scores, p and products
    are the same bits, except that the FP8 path also flushes pv = p x vs below
    2^-126.
    """
    import accuracy as acc

    rows = cmd["groups"] * cmd["tokens"]
    dim = cmd["dim"]
    length = cmd["len"]
    q, k, v, _ = inputs(cmd)
    first = ref.first_page(length, cmd["tokens"], cmd["window"])
    last = (length - 1) // ref.PAGE_TOKENS
    pages = last - first + 1
    padded = np.zeros(((last + 1) * ref.PAGE_TOKENS, dim))
    k_bits = ref.bf16_bits(ref.to_bf16(np.vstack([k, padded[length:]])))
    v_bits = ref.bf16_bits(ref.to_bf16(np.vstack([v, padded[length:]])))
    lo = first * ref.PAGE_TOKENS

    lib.ew_model_reset()
    acc.write(lib, acc.K_BASE, np.ascontiguousarray(k_bits[lo:]))
    acc.write(lib, acc.V_BASE, np.ascontiguousarray(v_bits[lo:]))
    table = np.full(last + 1, 0xFFFFFFFF, dtype=np.uint32)
    table[first:] = np.arange(pages, dtype=np.uint32)
    acc.write(lib, acc.BT_BASE, table)
    acc.write(lib, acc.Q_ADDR, ref.bf16_bits(ref.to_bf16(q)))
    inline = np.zeros(4, dtype=np.uint32)
    inline[:min(4, pages)] = np.arange(min(4, pages), dtype=np.uint32)
    tree = sum(b << (8 * i) for i, b in enumerate(cmd["tree"]))
    shape = argparse.Namespace(dtype="bf16", mask=cmd["mask"], window=cmd["window"] or 0,
                               groups=cmd["groups"], tokens=cmd["tokens"], part=0, tree=tree)
    block_log2 = int(np.log2(ref.PAGE_TOKENS * dim * 2))
    words = acc.descriptor(shape, {64: 0, 128: 1, 256: 2}[dim], length, first, inline,
                           block_log2, ref.fp32_bits(cmd["c"]))
    acc.write(lib, acc.DESC_ADDR, words)
    status = lib.ew_model_run(acc.DESC_ADDR)
    if status != 0:
        raise ValueError(f"tag {cmd['tag']}: model status {status}")
    out = ref.bits_bf16(acc.read(lib, acc.O_ADDR, np.uint16, rows * dim).reshape(rows, dim))
    lse = acc.read(lib, acc.LSE_ADDR, np.uint32, rows).view(np.float32).astype(np.float64)
    return out, lse


def check(cmd, lib=None):
    rows = cmd["groups"] * cmd["tokens"]
    q, k, v, vis = inputs(cmd)
    if lib is None:
        out = np.array([cmd["o"][r] for r in range(rows)])
        lse = np.array([cmd["lse"][r] for r in range(rows)])
    else:
        out, lse = model_run(lib, cmd)
    exp_out, exp_lse = ref.attention(q, k, v, cmd["c"], vis)
    ulp = ref.bf16_ulp(exp_out)
    with np.errstate(invalid="ignore"):
        dist = np.abs(out - exp_out) / ulp
    dist = np.where(np.isnan(dist), np.inf, dist)

    # Outputs below 2^-126 are flushed and lie outside the accuracy domain.
    # A zero reference (a fully masked row) and an engine output above the
    # smallest normal stay in the count.
    tiny = (exp_out != 0) & (np.abs(exp_out) < 2.0 ** -126) & (np.abs(out) <= 2.0 ** -126)
    inside = ~tiny

    seen = np.isfinite(exp_lse)
    lse_ok = np.all(np.isneginf(lse[~seen])) if (~seen).any() else True
    lse_err = np.abs(lse[seen] - exp_lse[seen]) / np.maximum(np.abs(exp_lse[seen]), 1e-30)
    return (out, exp_out, dist, inside, lse_ok,
            (float(lse_err.max()) if lse_err.size else 0.0))


def main():
    parser = argparse.ArgumentParser(description="Dumped outputs against float64 attention")
    parser.add_argument("dump")
    parser.add_argument("--model", metavar="LIB",
                        help="check the outputs of the model library on the dumped inputs instead")
    args = parser.parse_args()
    lib = None
    if args.model:
        import accuracy as acc
        lib = acc.load_model(args.model)
    cmds = read_dump(args.dump)
    if not cmds:
        print("accuracy: no command in the dump")
        return 1

    total = 0
    within = 0
    outside = 0
    worst = 0.0
    ok = True
    for cmd in cmds:
        out, exp_out, dist, inside, lse_ok, lse_err = check(cmd, lib)
        outside += int(np.count_nonzero(~inside))
        dist = np.where(inside, dist, 0.0)
        total += int(np.count_nonzero(inside))
        within += int(np.count_nonzero(inside & (dist <= 1.0)))
        worst = max(worst, float(dist.max()))
        print(f"accuracy: tag {cmd['tag']} G {cmd['groups']} T {cmd['tokens']} D {cmd['dim']} "
              f"L {cmd['len']}  max ULP {float(dist.max()):.3f}  "
              f"LSE max relative error {lse_err:.3e}")
        for r, col in np.argwhere(~inside):
            print(f"  outside the domain tag {cmd['tag']} row {r} col {col}: "
                  f"engine {out[r, col]:.9e} float64 {exp_out[r, col]:.9e}")
        if not lse_ok:
            print(f"accuracy: tag {cmd['tag']} a row that sees nothing has a finite LSE")
            ok = False
        for r, col in np.argwhere(dist > 1.0):
            print(f"  miss tag {cmd['tag']} row {r} col {col}: engine {out[r, col]:.9e} "
                  f"float64 {exp_out[r, col]:.9e} ULP {dist[r, col]:.3f}")

    if total == 0:
        print("accuracy: no element inside the domain")
        return 1
    fraction = within / total
    print(f"accuracy: {total} elements, {within} within 1 ULP ({100.0 * fraction:.4f} %), "
          f"max {worst:.3f} ULP, {outside} below 2^-126 not counted")
    ok = ok and fraction >= WITHIN_ONE_MIN and worst <= MAX_ULP
    print("accuracy: PASS" if ok else "accuracy: FAIL")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
