#!/usr/bin/env python3
# =============================================================================
# budget.py
# Error budget of the number pipeline, stage by stage
# =============================================================================

import argparse
import sys
import time

import numpy as np

sys.dont_write_bytecode = True
import accuracy as acc  # noqa: E402
import ew_ref as ref  # noqa: E402

# Study stages of the model, in pipeline order
STAGES = [
    ("aligned sum", 0x001),
    ("combined scale (FP8)", 0x002),
    ("16.32 score floor", 0x004),
    ("exponential", 0x008),
    ("p floor and pv flush", 0x010),
    ("p and pv rounding", 0x020),
    ("accumulation", 0x040),
    ("finalize and merge wide adds", 0x080),
    ("l and the reciprocal", 0x100),
    ("BF16 rounding", 0x200),
]
ALL = 0x3FF

# Shapes measured: dtype, D, L, G, partition pages (0 for the default)
SHAPES = [
    ("bf16", 64, 4096, 8, 0),
    ("bf16", 128, 4096, 8, 0),
    ("bf16", 256, 4096, 8, 0),
    ("fp8", 64, 4096, 8, 0),
    ("fp8", 256, 4096, 8, 0),
    ("bf16", 64, 4096, 8, 1),
    ("bf16", 64, 131072, 2, 0),
    ("fp8", 64, 131072, 2, 0),
    ("fp8", 256, 131072, 2, 0),
]


def study(lib, rows, dim, exact):
    lib.ew_model_study(1, exact)
    status = lib.ew_model_run(acc.DESC_ADDR)
    if status != 0:
        raise SystemExit(f"model status {status}")
    out = np.empty(rows * dim, dtype=np.float64)
    lib.ew_model_study_read(out.ctypes.data, out.size)
    return out.reshape(rows, dim)


def measure(args, lib):
    scene = acc.Scene(args, lib)
    want, _ = scene.reference()
    spread = scene.spread()
    ulp = ref.bf16_ulp(want)
    rows, dim = scene.rows, scene.dim

    def figures(out):
        rel = np.abs(out - want) / spread
        return float(np.sqrt(np.mean(rel * rel))), float(rel.max()), float((np.abs(out - want) / ulp).max())

    # All stages exact is the harness floor; all bit-exact must equal the model
    floor = figures(study(lib, rows, dim, ALL))
    full = study(lib, rows, dim, 0)
    bits = ref.bits_bf16(acc.read(lib, acc.O_ADDR, np.uint16, rows * dim).reshape(rows, dim))
    mismatch = int(np.count_nonzero(full != bits))
    total = figures(full)

    alone = []
    removed = []
    for _, stage in STAGES:
        alone.append(figures(study(lib, rows, dim, ALL & ~stage)))
        removed.append(figures(study(lib, rows, dim, stage)))
    lib.ew_model_study(0, 0)
    return floor, total, mismatch, alone, removed, float(np.median(np.abs(want) / spread))


def log2(x):
    return f"2^{np.log2(x):.1f}" if x > 0 else "0"


def budget(lib, seed=1, quick=False):
    """Every shape of SHAPES; False when the study leaves the model's bits."""
    ok = True
    for dtype, dim, context, groups, part in SHAPES:
        if quick and context > 4096:
            continue
        shape = argparse.Namespace(dtype=dtype, dim=dim, context=context, groups=groups, tokens=1,
                                   mask=0, tree=0, window=0, seed=seed, part=part, sharpness=1.0,
                                   part_default=None)
        start = time.time()
        floor, total, mismatch, alone, removed, median = measure(shape, lib)
        print(f"budget {acc.shape_name(shape)} ({time.time() - start:.0f} s)")
        print(f"  error as a fraction of the column spread (RMS of the values seen) and in output "
              f"ULPs; median |o| / spread {median:.3g}")
        print("  alone: this stage bit-exact, the others exact; others: this stage exact, the "
              "others bit-exact")
        print(f"  {'stage':30} {'alone rms':>11} {'alone max':>11} {'max ULP':>8}   "
              f"{'others rms':>11} {'others max':>11} {'max ULP':>8}")
        print(f"  {'none (harness floor)':30} {log2(floor[0]):>11} {log2(floor[1]):>11} {log2(floor[2]):>8}")
        for (name, _), a, r in zip(STAGES, alone, removed):
            print(f"  {name:30} {log2(a[0]):>11} {log2(a[1]):>11} {log2(a[2]):>8}   "
                  f"{log2(r[0]):>11} {log2(r[1]):>11} {log2(r[2]):>8}")
        print(f"  {'all (the model)':30} {log2(total[0]):>11} {log2(total[1]):>11} {total[2]:8.3f}")
        print(f"  study outputs that differ from the model's BF16 outputs: {mismatch}")
        ok &= mismatch == 0
    print("budget: study matches the model" if ok else "budget: FAIL study differs from the model")
    return ok


def main():
    parser = argparse.ArgumentParser(description="Error budget of the number pipeline")
    parser.add_argument("--lib", default=acc.DEFAULT_LIB)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--quick", action="store_true", help="only the 4,096-token shapes")
    args = parser.parse_args()
    lib = acc.load_model(args.lib)
    sys.exit(0 if budget(lib, args.seed, args.quick) else 1)


if __name__ == "__main__":
    main()
