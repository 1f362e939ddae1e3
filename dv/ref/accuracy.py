#!/usr/bin/env python3
# =============================================================================
# accuracy.py
# Model outputs against float64 attention, in BF16 ULPs
# =============================================================================

import argparse
import ctypes
import math
import os
import sys
import time

import numpy as np

# Keep bytecode out of the source tree
sys.dont_write_bytecode = True
import ew_ref as ref  # noqa: E402

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))
DEFAULT_LIB = os.path.join(ROOT, "build", "model", "libewmodel.so")

# =============================================================================
# Memory map of the test
# =============================================================================

DESC_ADDR = 0x0000_1000
Q_ADDR = 0x0001_0000
O_ADDR = 0x0002_0000
LSE_ADDR = 0x0003_0000
BT_BASE = 0x0004_0000
APP_ADDR = 0x0008_0000
SCALE_BASE = 0x0010_0000
K_BASE = 0x1_0000_0000
V_BASE = 0x2_0000_0000

BF16_NAN = 0x7FC0
FP8_NAN = 0x7F

# Acceptance bound
WITHIN_ONE_MIN = 0.999
MAX_ULP = 4.0


def load_model(path):
    lib = ctypes.CDLL(path)
    lib.ew_model_reset.restype = None
    lib.ew_model_mem_write_block.argtypes = [ctypes.c_uint64, ctypes.c_void_p, ctypes.c_uint64]
    lib.ew_model_mem_write_block.restype = None
    lib.ew_model_mem_read_block.argtypes = [ctypes.c_uint64, ctypes.c_void_p, ctypes.c_uint64]
    lib.ew_model_mem_read_block.restype = None
    lib.ew_model_set_part_default.argtypes = [ctypes.c_uint32]
    lib.ew_model_set_part_default.restype = None
    lib.ew_model_run.argtypes = [ctypes.c_uint64]
    lib.ew_model_run.restype = ctypes.c_int
    lib.ew_model_record.argtypes = [ctypes.c_int]
    lib.ew_model_record.restype = ctypes.c_uint32
    lib.ew_model_study.argtypes = [ctypes.c_int, ctypes.c_uint32]
    lib.ew_model_study.restype = None
    lib.ew_model_study_read.argtypes = [ctypes.c_void_p, ctypes.c_uint64]
    lib.ew_model_study_read.restype = None
    return lib


def write(lib, addr, array):
    data = np.ascontiguousarray(array)
    lib.ew_model_mem_write_block(addr, data.ctypes.data, data.nbytes)


def read(lib, addr, dtype, count):
    data = np.empty(count, dtype=dtype)
    lib.ew_model_mem_read_block(addr, data.ctypes.data, data.nbytes)
    return data


def descriptor(args, dcode, length, first, inline, page_shift, c_bits):
    words = np.zeros(32, dtype=np.uint32)
    flags = (1 if args.dtype == "fp8" else 0) | (args.mask << 1)
    flags |= (1 << 3) if args.window else 0
    words[0] = 0x5A5A | (flags << 16) | (0x01 << 24)
    words[1] = args.groups | (args.tokens << 4) | (dcode << 8) | (page_shift << 16) | (3 << 24)
    words[2] = length
    words[3] = first | (args.part << 16)
    words[4:8] = inline
    for index, addr in ((8, BT_BASE), (10, K_BASE), (12, V_BASE), (14, SCALE_BASE),
                        (16, Q_ADDR), (18, O_ADDR), (20, LSE_ADDR), (22, APP_ADDR)):
        words[index] = addr & 0xFFFFFFFF
        words[index + 1] = addr >> 32
    words[24] = c_bits
    words[25] = args.window
    tree = args.tree.to_bytes(8, "little")
    words[26] = int.from_bytes(tree[0:4], "little")
    words[27] = int.from_bytes(tree[4:8], "little")
    return words


# =============================================================================
# One run
# =============================================================================


class Scene:
    """Rounded inputs of one command, installed in the model's memory image."""

    def __init__(self, args, lib):
        dim = args.dim
        self.dim = dim
        self.length = length = args.context
        self.rows = rows = args.groups * args.tokens
        self.fp8 = fp8 = args.dtype == "fp8"
        rng = np.random.default_rng(args.seed)

        first = ref.first_page(length, args.tokens, args.window or None)
        last = (length - 1) // ref.PAGE_TOKENS
        pages = last - first + 1
        elem_bytes = 1 if fp8 else 2
        block_bytes = ref.PAGE_TOKENS * dim * elem_bytes
        page_shift = int(math.log2(block_bytes))

        # Rounded inputs, zero mean
        self.q = ref.to_bf16(rng.standard_normal((rows, dim), dtype=np.float32))
        self.c = ref.to_fp32(math.log2(math.e) / math.sqrt(dim) * args.sharpness)
        padded = (last + 1) * ref.PAGE_TOKENS
        shape = (padded, dim)
        if fp8:
            k = ref.to_fp8(rng.standard_normal(shape, dtype=np.float32) * 4.0)
            v = ref.to_fp8(rng.standard_normal(shape, dtype=np.float32) * 4.0)
            k_scale = ref.to_fp32(rng.uniform(0.1, 0.5, last + 1))
            v_scale = ref.to_fp32(rng.uniform(0.1, 0.5, last + 1))
            k_bits = k.view(np.uint8)
            v_bits = v.view(np.uint8)
            nan = FP8_NAN
        else:
            k = ref.to_bf16(rng.standard_normal(shape, dtype=np.float32))
            v = ref.to_bf16(rng.standard_normal(shape, dtype=np.float32))
            k_bits = k.view(np.uint16)
            v_bits = v.view(np.uint16)
            nan = BF16_NAN

        # Positions past L hold NaN, so a leak through the tail mask shows
        k_bits[length:] = nan
        v_bits[length:] = nan

        # Physical pages in random order
        phys = rng.permutation(pages).astype(np.uint32)
        table = np.full(last + 1, 0xFFFFFFFF, dtype=np.uint32)
        table[first:] = phys
        inline = np.zeros(4, dtype=np.uint32)
        count = min(4, pages)
        inline[:count] = phys[:count]

        lib.ew_model_reset()
        if args.part_default is not None:
            lib.ew_model_set_part_default(args.part_default)
        k_mem = np.zeros((pages, ref.PAGE_TOKENS, dim), dtype=k_bits.dtype)
        v_mem = np.zeros((pages, ref.PAGE_TOKENS, dim), dtype=v_bits.dtype)
        k_pages = k_bits.reshape(last + 1, ref.PAGE_TOKENS, dim)
        v_pages = v_bits.reshape(last + 1, ref.PAGE_TOKENS, dim)
        k_mem[phys] = k_pages[first:]
        v_mem[phys] = v_pages[first:]
        write(lib, K_BASE, k_mem)
        write(lib, V_BASE, v_mem)
        del k_mem, v_mem
        if fp8:
            scales = np.zeros((pages, 2), dtype=np.float32)
            scales[phys, 0] = k_scale[first:]
            scales[phys, 1] = v_scale[first:]
            write(lib, SCALE_BASE, scales)
        write(lib, BT_BASE, table)
        write(lib, Q_ADDR, self.q.view(np.uint16))
        words = descriptor(args, {64: 0, 128: 1, 256: 2}[dim], length, first, inline, page_shift,
                           ref.fp32_bits(self.c))
        write(lib, DESC_ADDR, words)

        window = args.window or None
        self.vis = ref.visibility(length, args.groups, args.tokens, args.mask, window,
                                  tree_rows(args.tree))
        self.k = k[:length]
        self.v = v[:length]
        self.k_scale = np.repeat(k_scale, ref.PAGE_TOKENS)[:length] if fp8 else None
        self.v_scale = np.repeat(v_scale, ref.PAGE_TOKENS)[:length] if fp8 else None

    def reference(self):
        """Float64 outputs and LSE on the same rounded inputs."""
        return ref.attention(self.q, self.k, self.v, self.c, self.vis, self.k_scale, self.v_scale)

    def spread(self):
        """Per row and column, the RMS of the (scaled) values the row sees."""
        values = np.asarray(self.v, dtype=np.float64)
        if self.v_scale is not None:
            values = values * np.asarray(self.v_scale, dtype=np.float64)[:, None]
        values = np.where(np.isfinite(values), values, 0.0)
        seen = self.vis.astype(np.float64)
        count = np.maximum(seen.sum(axis=1), 1.0)
        return np.sqrt((seen @ (values * values)) / count[:, None])


def shape_name(args):
    return (f"{args.dtype} D={args.dim} L={args.context} G={args.groups} T={args.tokens} "
            f"mask={args.mask} window={args.window} part={args.part or args.part_default or 64} "
            f"seed={args.seed}")


def run(args, lib, quiet=False):
    scene = Scene(args, lib)
    rows = scene.rows
    dim = scene.dim
    start = time.time()
    status = lib.ew_model_run(DESC_ADDR)
    model_time = time.time() - start
    if status != 0:
        print(f"FAIL model status {status} detail {lib.ew_model_record(1):#x}")
        return False, None
    out_bits = read(lib, O_ADDR, np.uint16, rows * dim).reshape(rows, dim)
    lse_bits = read(lib, LSE_ADDR, np.uint32, rows)
    out = ref.bits_bf16(out_bits)
    lse = lse_bits.view(np.float32).astype(np.float64)
    exp_out, exp_lse = scene.reference()

    ulp = ref.bf16_ulp(exp_out)
    with np.errstate(invalid="ignore"):
        dist = np.abs(out - exp_out) / ulp
    dist = np.where(np.isnan(dist), np.inf, dist)
    total = dist.size
    within = np.count_nonzero(dist <= 1.0)
    misses = np.argwhere(dist > 1.0)
    max_ulp = float(dist.max())
    fraction = within / total
    beyond4 = int(np.count_nonzero(dist > MAX_ULP))

    finite_lse = np.isfinite(exp_lse)
    lse_err = np.abs(lse[finite_lse] - exp_lse[finite_lse]) / np.maximum(np.abs(exp_lse[finite_lse]), 1e-30)

    name = shape_name(args)
    ok = fraction >= WITHIN_ONE_MIN and max_ulp <= MAX_ULP
    miss_list = [(name, int(r), int(col), float(out[r, col]), float(exp_out[r, col]), float(dist[r, col]))
                 for r, col in misses]
    if not quiet or len(misses):
        print(f"run {name}")
        print(f"  model time {model_time:.1f} s")
        print(f"  elements {total}  within 1 ULP {within} ({100.0 * fraction:.4f} %)  "
              f"max ULP {max_ulp:.3f}  misses {len(misses)}")
        print(f"  LSE max relative error {lse_err.max() if lse_err.size else 0.0:.3e}")
        if len(misses):
            print("  misses (row, column, model value, float64 value, ULP distance)")
            for _, r, col, got, want, ulps in miss_list:
                print(f"    ({r}, {col}, {got:.9e}, {want:.9e}, {ulps:.3f})")
        print("  PASS" if ok else "  FAIL acceptance bound missed")
    return ok, (name, total, fraction, max_ulp, len(misses), beyond4, within, miss_list)


def tree_rows(tree):
    return [(tree >> (8 * i)) & 0xFF for i in range(8)]


def sweep(args, lib):
    """Every shape of the acceptance table."""
    results = []
    all_ok = True
    misses = []
    for dtype in ("bf16", "fp8"):
        for dim in (64, 128, 256):
            for context in (256, 4096, 131072):
                args.dtype = dtype
                args.dim = dim
                args.context = context
                ok, figures = run(args, lib)
                all_ok &= ok
                results.append((ok, dtype, dim, context, figures))
                if figures is not None:
                    misses += figures[7]
    print("summary")
    print(f"  {'dtype':6} {'D':>4} {'L':>7} {'elements':>9} {'within 1 ULP':>13} {'max ULP':>8} {'misses':>7}")
    for ok, dtype, dim, context, figures in results:
        if figures is None:
            print(f"  {dtype:6} {dim:4} {context:7}  model error")
            continue
        _, total, fraction, max_ulp, count = figures[:5]
        print(f"  {dtype:6} {dim:4} {context:7} {total:9} {100.0 * fraction:12.4f}% {max_ulp:8.3f} "
              f"{count:7}  {'pass' if ok else 'FAIL'}")
    print_misses(misses)
    return all_ok


def print_misses(misses):
    print(f"misses beyond 1 ULP: {len(misses)}")
    for name, r, col, got, want, ulps in misses:
        print(f"  {name} row {r} col {col} model {got:.9e} float64 {want:.9e} ULP {ulps:.3f}")


# =============================================================================
# Many short commands
# =============================================================================

def random_shape(base, seed):
    """A short command of mixed shape, drawn from the seed."""
    rng = np.random.default_rng(1_000_003 * seed + 7)
    args = argparse.Namespace(**vars(base))
    args.seed = seed
    args.dtype = ("bf16", "fp8")[rng.integers(2)]
    args.dim = (64, 128, 256)[rng.integers(3)]
    args.groups = int(rng.integers(1, 9))
    args.tokens = int(rng.integers(1, 9))
    args.context = int(rng.integers(args.tokens, 1025))
    args.mask = int(rng.integers(3))
    args.tree = int(rng.integers(0, 1 << 63)) | 0x0101010101010101
    args.window = int(rng.integers(1, args.context + 1)) if rng.integers(4) == 0 else 0
    args.part = int(rng.integers(1, 5)) if rng.integers(3) == 0 else 0
    args.part_default = None
    return args


_WORKER_LIB = None


def _worker_init(path):
    global _WORKER_LIB
    _WORKER_LIB = load_model(path)


def _worker_run(task):
    base, seed = task
    args = random_shape(base, seed)
    ok, figures = run(args, _WORKER_LIB, quiet=True)
    if figures is None:
        return seed, None
    name, total, _, max_ulp, count, beyond4, within, misses = figures
    return seed, (name, total, within, max_ulp, beyond4, misses)


def many(args):
    """Short commands over many seeds until args.outputs outputs are compared."""
    import multiprocessing

    jobs = max(1, min(4, args.jobs))
    total = within = beyond4 = 0
    worst = 0.0
    worst_name = ""
    misses = []
    failed = []
    seed = args.seed_base
    start = time.time()
    base = argparse.Namespace(**vars(args))
    with multiprocessing.get_context("fork").Pool(jobs, _worker_init, (args.lib,)) as pool:
        while total < args.outputs:
            batch = [(base, seed + i) for i in range(64 * jobs)]
            seed += len(batch)
            for s, figures in pool.imap_unordered(_worker_run, batch):
                if figures is None:
                    failed.append(s)
                    continue
                name, count, ok_count, max_ulp, over4, miss_list = figures
                total += count
                within += ok_count
                beyond4 += over4
                misses += miss_list
                if max_ulp > worst:
                    worst = max_ulp
                    worst_name = name
            print(f"  seeds to {seed - 1}: {total} outputs, {len(misses)} beyond 1 ULP, {beyond4} beyond 4, "
                  f"max ULP {worst:.3f}, {time.time() - start:.0f} s", flush=True)
    seeds = seed - args.seed_base
    fraction = within / total if total else 0.0
    print(f"many: {seeds} commands (seeds {args.seed_base} to {seed - 1}), {total} outputs, "
          f"{jobs} processes, {time.time() - start:.0f} s")
    print(f"  within 1 ULP {within} ({100.0 * fraction:.5f} %)  beyond 4 ULP {beyond4}  "
          f"max ULP {worst:.3f} ({worst_name})")
    if failed:
        print(f"  model errors at seeds {failed}")
    print_misses(misses)
    ok = not failed and total >= args.outputs and beyond4 == 0 and fraction >= WITHIN_ONE_MIN
    print("  PASS" if ok else "  FAIL acceptance bound missed")
    return ok


def main():
    parser = argparse.ArgumentParser(description="Model outputs against float64 attention")
    parser.add_argument("--lib", default=DEFAULT_LIB)
    parser.add_argument("--dtype", choices=["bf16", "fp8"], default="bf16")
    parser.add_argument("--dim", type=int, choices=[64, 128, 256], default=128)
    parser.add_argument("--context", type=int, default=4096)
    parser.add_argument("--groups", type=int, default=8)
    parser.add_argument("--tokens", type=int, default=1)
    parser.add_argument("--mask", type=int, choices=[0, 1, 2], default=0)
    parser.add_argument("--tree", type=lambda x: int(x, 0), default=0)
    parser.add_argument("--window", type=int, default=0)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--sharpness", type=float, default=1.0,
                        help="factor on the softmax scale log2(e) / sqrt(D)")
    parser.add_argument("--part", type=int, default=0, help="descriptor partition size, 0 for the CSR default")
    parser.add_argument("--part-default", type=int, default=None, help="CSR default partition size")
    parser.add_argument("--sweep", nargs="?", const="table", choices=["table", "many", "budget", "full"],
                        help="table: BF16 and FP8 at D = 64, 128, 256 and L = 256, 4096, 131072; "
                             "many: short mixed commands over many seeds; budget: error of each "
                             "stage (budget.py); full: all three")
    parser.add_argument("--outputs", type=int, default=10_000_000, help="outputs of the many-seed run")
    parser.add_argument("--seed-base", type=int, default=1, help="first seed of the many-seed run")
    parser.add_argument("--jobs", type=int, default=4, help="processes of the many-seed run, at most 4")
    args = parser.parse_args()
    lib = load_model(args.lib)
    if not args.sweep:
        ok, _ = run(args, lib)
        sys.exit(0 if ok else 1)
    ok = True
    if args.sweep in ("table", "full"):
        ok &= sweep(args, lib)
    if args.sweep in ("many", "full"):
        ok &= many(args)
    if args.sweep in ("budget", "full"):
        import budget
        ok &= budget.budget(lib, args.seed)
    sys.exit(0 if ok else 1)


if __name__ == "__main__":
    main()
