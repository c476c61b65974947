#!/usr/bin/env python3
"""Block error rate of the model against double-precision belief propagation."""

import argparse
import math
import multiprocessing
import sys
import time
from dataclasses import dataclass, replace
from pathlib import Path

import numpy as np
from py3gpp.nrCodeBlockSegmentLDPC import nrCodeBlockSegmentLDPC
from py3gpp.nrCRCEncode import nrCRCEncode

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

from ym_model import case  # noqa: E402
from ym_model import decoder as model_decoder  # noqa: E402
from ym_model import tables  # noqa: E402
from ym_model.decoder import BlockDecoder  # noqa: E402
from ym_model.derive import derive  # noqa: E402
from ym_model.descriptor import Descriptor  # noqa: E402
from ym_model.ratematch import deinterleave, positions, rate_recover, scale_llrs  # noqa: E402
from ym_model.system import active_rows, channel_values  # noqa: E402
from ym_model.transmit import ldpc_encode, rate_match_tb  # noqa: E402

TARGET_DB = 0.3
TARGET_BLER = 0.1
QM = 2
LLR_UNIT = 4.0
FILLER_LLR = 700.0
PHI_LIMIT = 700.0


@dataclass(frozen=True)
class Setup:
    name: str
    bg: int
    A: int
    E: int
    llr_scale: int
    ebn0: tuple
    frames: int
    variant_frames: int
    mode: str

    @property
    def rate(self):
        return self.A / self.E


def _grid(first, last, step):
    return tuple(round(first + k * step, 3) for k in range(int(round((last - first) / step)) + 1))


# Code, llr_scale, Eb/N0 grid in dB, frames per point for the decoders and for the
# variants, and the min-sum mode the specification names for the code
SETUPS = {
    "BG1": Setup("BG1", 1, 8424, 16896, 32, _grid(1.25, 1.85, 0.05), 400, 160, "normalized"),
    "BG2": Setup("BG2", 2, 560, 1728, 32, _grid(1.0, 1.8, 0.1), 2000, 400, "offset"),
}


def phi(x):
    """-log(tanh(x / 2)) for x >= 0, accurate at both ends."""
    e = np.exp(-x)
    with np.errstate(divide="ignore"):
        small = np.log1p(e) - np.log(-np.expm1(-x))
        large = np.log1p(e) - np.log1p(-e)
    return np.where(x < 1.0, small, large)


def exclusive_sum(values):
    """Sum over every other row, from prefix and suffix sums so nothing cancels."""
    prefix = np.zeros_like(values)
    suffix = np.zeros_like(values)
    np.cumsum(values[:-1], axis=0, out=prefix[1:])
    np.cumsum(values[:0:-1], axis=0, out=suffix[-2::-1])
    return prefix + suffix


class FloatLayered:
    """Layered decoder in double precision over every column of the graph.

    check "bp" is sum-product by exact box-plus, "nms" is min-sum scaled by
    norm. An extension column keeps APP = ch + c2v and, having degree one,
    sends ch, as in full belief propagation.
    """

    def __init__(self, bg, zc, check="bp", norm=0.75):
        self.bg = bg
        self.zc = zc
        self.check = check
        self.norm = norm
        table = tables.shifts(bg, zc)
        lanes = np.arange(zc)
        self.cols = []
        self.idx = []
        for row, columns in enumerate(tables.row_columns(bg)):
            cols = np.array(columns, dtype=np.int64)
            self.cols.append(cols[:, None])
            self.idx.append((lanes[None, :] + table[row, cols][:, None]) % zc)

    def check_node(self, v2c):
        mag = np.abs(v2c)
        negative = v2c < 0
        out_neg = negative ^ np.bitwise_xor.reduce(negative, axis=0)[None, :]
        if self.check == "bp":
            out_mag = phi(exclusive_sum(phi(np.minimum(mag, PHI_LIMIT))))
        else:
            lanes = np.arange(mag.shape[1])
            first = np.argmin(mag, axis=0)
            min1 = mag[first, lanes]
            rest = mag.copy()
            rest[first, lanes] = np.inf
            min2 = rest.min(axis=0)
            index = np.arange(mag.shape[0])[:, None]
            out_mag = self.norm * np.where(index == first[None, :], min2[None, :], min1[None, :])
        return np.where(out_neg, -out_mag, out_mag)

    def syndrome_ok(self, app, rows):
        hard = app < 0
        return not any(np.bitwise_xor.reduce(hard[self.cols[r], self.idx[r]], axis=0).any() for r in rows)

    def decode(self, ch, active_ext, max_iter):
        order = tables.layer_order(self.bg, active_ext)
        app = np.array(ch, dtype=np.float64)
        c2v = {row: np.zeros(self.idx[row].shape) for row in order}
        iters = 0
        for _ in range(max_iter):
            iters += 1
            for row in order:
                cols, idx = self.cols[row], self.idx[row]
                v2c = app[cols, idx] - c2v[row]
                c2v[row] = self.check_node(v2c)
                app[cols, idx] = v2c + c2v[row]
            if self.syndrome_ok(app, order):
                break
        return app, iters


class ModelVariant(BlockDecoder):
    """The model's decoder with one number format or rounding changed.

    The model reads APP_MAX as a module constant, so it is swapped for the
    duration of each decode and restored afterwards.
    """

    def __init__(self, *args, app_max=127, c2v_max=31, norm=(3, 2), rounding="floor", **kwargs):
        super().__init__(*args, **kwargs)
        self.app_max = app_max
        self.c2v_max = c2v_max
        self.factor, self.shift = norm
        self.rounding = rounding

    def scale(self, mag):
        if self.offset_ms:
            return np.minimum(self.c2v_max, np.maximum(0, mag - self.ms_offset))
        bias = (1 << (self.shift - 1)) if self.rounding == "round" else 0
        scaled = (self.factor * mag + bias) >> self.shift
        if self.rounding == "floor-min1":
            scaled = np.maximum(scaled, np.minimum(mag, 1))
        return np.minimum(self.c2v_max, scaled)

    def decode(self, *args, **kwargs):
        saved = model_decoder.APP_MAX
        model_decoder.APP_MAX = self.app_max
        try:
            return super().decode(*args, **kwargs)
        finally:
            model_decoder.APP_MAX = saved


# Decoders beside the reference on every frame: name, kind, options. The first
# is the baseline of the variants.
NORMALIZED = "model-normalized"
OFFSET = "model-offset"
FLOAT = "float-normalized"
DECODERS = [
    (NORMALIZED, "model", {}),
    (FLOAT, "float", {"check": "nms"}),
    (OFFSET, "model", {"offset_ms": 1, "ms_offset": 2}),
]
MODES = {"normalized": NORMALIZED, "offset": OFFSET}

# Decoders on the first frames of each point only
FORMAT_VARIANTS = [
    ("c2v-63", "variant", {"c2v_max": 63}),
    ("app-10b", "variant", {"app_max": 511}),
    ("ch-8b", "variant", {"ch_max": 127}),
    ("all-wide", "variant", {"app_max": 511, "c2v_max": 511, "ch_max": 127}),
    ("norm-round", "variant", {"rounding": "round"}),
    ("norm-min1", "variant", {"rounding": "floor-min1"}),
    ("norm-13/16", "variant", {"norm": (13, 4)}),
    ("norm-7/8", "variant", {"norm": (7, 3)}),
    ("offset-1", "variant", {"offset_ms": 1, "ms_offset": 1}),
    ("offset-3", "variant", {"offset_ms": 1, "ms_offset": 3}),
]
SCALE_VARIANTS = [(f"scale-{k}", "model", {"llr_scale": k}) for k in (16, 20, 24, 40, 48, 64)]
VARIANTS = {"none": [], "format": FORMAT_VARIANTS, "scale": SCALE_VARIANTS,
            "all": FORMAT_VARIANTS + SCALE_VARIANTS}
SUBSET = "model/v"


class Link:
    """One code on QPSK and AWGN, with the reference and every decoder under test."""

    def __init__(self, setup, max_iter, decoders):
        self.setup = setup
        self.max_iter = max_iter
        self.desc = Descriptor(bg2=int(setup.bg == 2), qm=QM, tbs=setup.A, g=setup.E,
                               max_iter=max_iter, llr_scale=setup.llr_scale)
        p = derive(self.desc)
        if p.errors or p.C != 1:
            raise ValueError(f"{setup.name}: the code must be one legal block ({p.errors}, C {p.C})")
        self.p = p
        self.positions = positions(p, setup.E)
        self.final = p.kernel_final(0)
        self.reference = FloatLayered(p.bg, p.zc, "bp")
        self.decoders = []
        for _, kind, options in decoders:
            options = dict(options)
            channel = (options.pop("ch_max", 31), options.pop("llr_scale", setup.llr_scale))
            if kind == "float":
                dec = FloatLayered(p.bg, p.zc, **options)
            elif kind == "model":
                dec = BlockDecoder(p.bg, p.zc, p.Kp, p.crc_kind, **options)
            else:
                dec = ModelVariant(p.bg, p.zc, p.Kp, p.crc_kind, **options)
            self.decoders.append((kind, channel, dec))

    def snr_db(self, ebn0_db):
        """Es/N0 of one BPSK dimension, the testbench's snr_db."""
        return ebn0_db + 10.0 * math.log10(self.setup.rate)

    def encode(self, rngs):
        """Sent blocks (K' by frames) and rate-matched bits, one array per frame.

        The frames are LDPC-encoded in one call because py3gpp rebuilds its
        encoding matrices on every call.
        """
        s = self.setup
        kind = "24A" if self.p.tb_crc24 else "16"
        blocks = [nrCodeBlockSegmentLDPC(nrCRCEncode(rng.integers(0, 2, s.A), kind)[:, 0], s.bg)
                  for rng in rngs]
        cbs = np.concatenate(blocks, axis=1)
        coded = ldpc_encode(cbs, s.bg)
        tx = [rate_match_tb(coded[:, [j]], self.p, self.desc) for j in range(len(rngs))]
        return cbs[:self.p.Kp].astype(np.uint8), tx

    def channel(self, tx, ebn0_db, rng):
        """Float LLRs and the 8-bit stream LLRs quantized as the testbench does."""
        snr = 10.0 ** (self.snr_db(ebn0_db) / 10.0)
        sigma = math.sqrt(1.0 / (2.0 * snr))
        received = (1.0 - 2.0 * tx.astype(np.float64)) + rng.normal(0.0, sigma, len(tx))
        llr = 2.0 * received / sigma**2
        return llr, np.clip(np.round(llr * LLR_UNIT), -128, 127).astype(np.int64)

    def float_channel(self, llr):
        p = self.p
        soft = np.zeros(tables.N_COLS[p.bg] * p.zc)
        np.add.at(soft, self.positions, deinterleave(llr, QM))
        soft[p.filler_lo:p.filler_hi] = FILLER_LLR
        ch = np.zeros((tables.COLS[p.bg], p.zc))
        ch[2:] = soft.reshape(-1, p.zc)
        return ch

    def fixed_channel(self, stream, ch_max=31, llr_scale=None):
        """Channel values and active rows through the model's ingress and rate recovery."""
        p = self.p
        soft, rx_map = rate_recover(p, scale_llrs(stream, llr_scale or self.setup.llr_scale), QM)
        combined = np.zeros(tables.N_COLS[p.bg] * p.zc, dtype=np.int16)
        combined[:p.Ncb] = soft
        if ch_max == 31:
            ch = channel_values(p, combined)
        else:
            ch = np.zeros((tables.COLS[p.bg], p.zc), dtype=np.int32)
            flat = np.clip(combined.astype(np.int32), -ch_max, ch_max)
            flat[p.filler_lo:p.filler_hi] = ch_max
            ch[2:] = flat.reshape(-1, p.zc)
        return ch, active_rows(p.bg, rx_map)

    def float_bits(self, app):
        return (app[:tables.INFO_COLS[self.p.bg]] < 0).astype(np.uint8).ravel()[:self.p.Kp]

    def run(self, rngs, ebn0_db):
        """Block errors and iterations of the reference, then of each decoder."""
        sent, tx = self.encode(rngs)
        errors = np.zeros(1 + len(self.decoders), dtype=np.int64)
        iters = np.zeros_like(errors)
        for j, rng in enumerate(rngs):
            llr, stream = self.channel(tx[j], ebn0_db, rng)
            ch_float = self.float_channel(llr)
            _, active = self.fixed_channel(stream)
            app, count = self.reference.decode(ch_float, active, self.max_iter)
            errors[0] += np.any(self.float_bits(app) != sent[:, j])
            iters[0] += count
            fixed = {}
            for k, (kind, channel, dec) in enumerate(self.decoders, 1):
                if kind == "float":
                    app, count = dec.decode(ch_float, active, self.max_iter)
                    bits = self.float_bits(app)
                else:
                    if channel not in fixed:
                        fixed[channel] = self.fixed_channel(stream, *channel)[0]
                    result = dec.decode(fixed[channel], active, 1, self.max_iter, 0, self.final)
                    bits, count = result.bits, result.iters
                errors[k] += np.any(bits != sent[:, j])
                iters[k] += count
        return errors, iters


def self_check(setup, max_iter):
    """Stop unless the code, the quantizer and the decoders behave."""
    name = setup.name
    link = Link(setup, max_iter, DECODERS)
    p = link.p

    # Check every row of the graph on one codeword
    tb = nrCRCEncode(np.random.default_rng([0, 99]).integers(0, 2, p.A), "24A" if p.tb_crc24 else "16")
    cbs = nrCodeBlockSegmentLDPC(tb[:, 0], p.bg)
    word = np.concatenate([cbs[:2 * p.zc, 0], ldpc_encode(cbs, p.bg)[:, 0]])
    word[word < 0] = 0
    if not link.reference.syndrome_ok((1.0 - 2.0 * word).reshape(-1, p.zc), range(tables.ROWS[p.bg])):
        raise SystemExit(f"bler: {name}: an encoded block fails a parity check")

    # Compare box-plus with the tanh rule
    v2c = np.random.default_rng([0, 95]).normal(0.0, 4.0, (7, 16))
    t = np.tanh(v2c / 2)
    expect = np.array([2 * np.arctanh(np.prod(np.delete(t, i, axis=0), axis=0)) for i in range(7)])
    if not np.allclose(link.reference.check_node(v2c), expect, rtol=1e-9, atol=1e-12):
        raise SystemExit(f"bler: {name}: the box-plus check node differs from the tanh rule")

    # Compare the quantizer with the testbench's
    _, tx = link.encode([np.random.default_rng([0, 98])])
    _, stream = link.channel(tx[0], 3.0, np.random.default_rng([0, 97]))
    spec = {"snr_db": link.snr_db(3.0), "llr_unit": LLR_UNIT, "amp": 40}
    if not np.array_equal(stream, case._llrs_from_bits(tx[0], spec, np.random.default_rng([0, 97]))):
        raise SystemExit(f"bler: {name}: quantized LLRs differ from the testbench's")

    # Decode a clean frame
    errors, iters = link.run([np.random.default_rng([0, 96])], 8.0)
    if errors.any():
        raise SystemExit(f"bler: {name}: a decoder fails at 8 dB ({errors.tolist()})")
    print(f"bler: {name} self-check passed, iterations at 8 dB {iters.tolist()}", flush=True)


_LINKS = {}


def _setup(name, llr_scale):
    return replace(SETUPS[name], llr_scale=llr_scale) if llr_scale else SETUPS[name]


def _work(task):
    name, point, first, count, ebn0_db, seed, max_iter, variants, llr_scale = task
    key = (name, max_iter, variants, llr_scale)
    if key not in _LINKS:
        _LINKS[key] = Link(_setup(name, llr_scale), max_iter, DECODERS + VARIANTS[variants])
    graph = list(SETUPS).index(name)
    rngs = [np.random.default_rng([seed, graph, point, frame]) for frame in range(first, first + count)]
    errors, iters = _LINKS[key].run(rngs, ebn0_db)
    return name, point, count, variants, errors, iters


def crossing(ebn0, bler, frames):
    """Eb/N0 at the target block error rate by log-linear interpolation.

    Returns the point and its standard error from the binomial spread of the
    two points around it, or None when the grid does not bracket it. A point
    without errors counts half an error so that its logarithm exists.
    """
    bler = [max(b, 0.5 / n) for b, n in zip(bler, frames)]
    for k in range(len(ebn0) - 1):
        hi, lo = bler[k], bler[k + 1]
        if hi >= TARGET_BLER > lo:
            slope = (math.log(hi) - math.log(lo)) / (ebn0[k + 1] - ebn0[k])
            x = ebn0[k] + (math.log(hi) - math.log(TARGET_BLER)) / slope
            spread = [math.sqrt((1 - b) / (b * n)) for b, n in ((hi, frames[k]), (lo, frames[k + 1]))]
            weight = (x - ebn0[k]) / (ebn0[k + 1] - ebn0[k])
            return x, math.hypot((1 - weight) * spread[0], weight * spread[1]) / slope
    return None


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--graphs", nargs="+", default=list(SETUPS), choices=list(SETUPS))
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--max-iter", type=int, default=8)
    parser.add_argument("--variants", choices=list(VARIANTS), default="none",
                        help="decoders run beside the model on the first frames of each point")
    parser.add_argument("--frames", type=int, default=0, help="frames per point (0: the setup's)")
    parser.add_argument("--variant-frames", type=int, default=-1,
                        help="frames per point for the variants (-1: the setup's)")
    parser.add_argument("--llr-scale", type=int, default=0, help="llr_scale (0: the setup's)")
    parser.add_argument("--ebn0", type=float, nargs="+", help="Eb/N0 grid in dB for every graph")
    parser.add_argument("--chunk", type=int, default=20)
    args = parser.parse_args()

    # The model's own tally over the variants' frames is the baseline of each variant
    baseline = [SUBSET] if args.variants != "none" else []
    main_names = ["bp"] + [d[0] for d in DECODERS]
    names = main_names + baseline + [d[0] for d in VARIANTS[args.variants]]
    plan = {}
    tasks = []
    for name in args.graphs:
        s = _setup(name, args.llr_scale)
        grid = tuple(args.ebn0) if args.ebn0 else s.ebn0
        frames = args.frames or s.frames
        extra = s.variant_frames if args.variant_frames < 0 else args.variant_frames
        extra = min(frames, -(-extra // args.chunk) * args.chunk) if args.variants != "none" else 0
        plan[name] = (s, grid, frames, extra)
        for point, ebn0_db in enumerate(grid):
            for first in range(0, frames, args.chunk):
                variants = args.variants if first < extra else "none"
                tasks.append((name, point, first, min(args.chunk, frames - first), ebn0_db, args.seed,
                              args.max_iter, variants, args.llr_scale))
    # Heavy tasks first so the pool drains evenly
    tasks.sort(key=lambda t: (t[7] == "none", t[1]))

    print(f"bler: {len(tasks)} tasks on {args.jobs} processes, QPSK on AWGN, max_iter {args.max_iter}, "
          f"seed {args.seed}", flush=True)
    print(f"bler: decoders {', '.join(names)}", flush=True)
    for name, (s, grid, frames, extra) in plan.items():
        print(f"bler: {name} A {s.A} E {s.E} rate A/E {s.rate:.4f} llr_scale {s.llr_scale} "
              f"llr_unit {LLR_UNIT:g}, Eb/N0 {grid[0]:.2f} to {grid[-1]:.2f} dB in {len(grid)} points, "
              f"{frames} frames per point ({extra} for variants)",
              flush=True)
    for name in args.graphs:
        self_check(_setup(name, args.llr_scale), args.max_iter)

    # Simulate
    start = time.time()
    tally = {(n, p): {d: np.zeros(3, dtype=np.int64) for d in names}
             for n in args.graphs for p in range(len(plan[n][1]))}
    remaining = {}
    for task in tasks:
        remaining[(task[0], task[1])] = remaining.get((task[0], task[1]), 0) + 1
    step = max(1, len(tasks) // 20)
    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.imap_unordered(_work, tasks)
        for done, (name, point, count, variants, errors, iters) in enumerate(results, 1):
            if done % step == 0:
                print(f"bler: {done} of {len(tasks)} tasks  [{time.time() - start:.0f} s]", flush=True)
            decoders = main_names + [d[0] for d in VARIANTS[variants]]
            for d, e, i in zip(decoders, errors, iters):
                tally[(name, point)][d] += (count, e, i)
            if variants != "none":
                tally[(name, point)][SUBSET] += (count, errors[1], iters[1])
            remaining[(name, point)] -= 1
            if not remaining[(name, point)]:
                cells = " ".join(f"{d} {t[1]}/{t[0]}" for d, t in tally[(name, point)].items() if t[0])
                print(f"bler: {name} Eb/N0 {plan[name][1][point]:.2f} dB  {cells}  "
                      f"[{time.time() - start:.0f} s]", flush=True)

    # Curves
    points = {}
    for name in args.graphs:
        s, grid = plan[name][:2]
        print()
        print(f"{name} block error rate (mean iterations) against Eb/N0 in dB")
        shown = [d for d in names if tally[(name, 0)][d][0]]
        print(f"{'Eb/N0':>6} " + " ".join(f"{d:>16}" for d in shown))
        for point, ebn0_db in enumerate(grid):
            row = tally[(name, point)]
            print(f"{ebn0_db:6.2f} " + " ".join(
                f"{row[d][1] / row[d][0]:9.4f} ({row[d][2] / row[d][0]:4.2f})" for d in shown))
        for d in shown:
            counts = [tally[(name, p)][d] for p in range(len(grid))]
            points[(name, d)] = crossing(list(grid), [c[1] / c[0] for c in counts], [c[0] for c in counts])

    # Crossings
    print()
    print(f"Eb/N0 at block error rate {TARGET_BLER:g} and gap to belief propagation, "
          f"max_iter {args.max_iter}, seed {args.seed}, one standard error after +/-")
    print(f"{'graph':6} {'decoder':16} {'Eb/N0 dB':>9} {'+/-':>6} {'Es/N0 dB':>9} {'gap dB':>7} {'+/-':>6} "
          f"{'to model/v':>10}")
    for name in args.graphs:
        s = plan[name][0]
        ref = points.get((name, "bp"))
        subset = points.get((name, SUBSET))
        for index, d in enumerate(names):
            if (name, d) not in points:
                continue
            point = points[(name, d)]
            if point is None:
                print(f"{name:6} {d:16} {'not bracketed':>16}")
                continue
            line = f"{name:6} {d:16} {point[0]:9.3f} {point[1]:6.3f} {point[0] + 10.0 * math.log10(s.rate):9.3f}"
            if ref is not None and d != "bp":
                line += f" {point[0] - ref[0]:7.3f} {math.hypot(point[1], ref[1]):6.3f}"
            if subset is not None and SUBSET in names and index > names.index(SUBSET):
                line += f" {point[0] - subset[0]:10.3f}"
            print(line)

    # Split the normalized loss into min-sum itself and the number format
    print()
    print("Loss of normalized min-sum at 0.75, same frames and iterations (dB)")
    print(f"{'graph':6} {'algorithm':>10} {'+/-':>6} {'fixed point':>12} {'+/-':>6} {'total':>7}")
    for name in args.graphs:
        ref, flt, fixed = (points.get((name, d)) for d in ("bp", FLOAT, NORMALIZED))
        if None in (ref, flt, fixed):
            print(f"{name:6} {'not bracketed':>17}")
            continue
        print(f"{name:6} {flt[0] - ref[0]:10.3f} {math.hypot(flt[1], ref[1]):6.3f} "
              f"{fixed[0] - flt[0]:12.3f} {math.hypot(fixed[1], flt[1]):6.3f} {fixed[0] - ref[0]:7.3f}")

    # Judge each mode of the model; the run fails when the specification's mode misses
    verdicts = []
    failed = False
    for name in args.graphs:
        ref = points.get((name, "bp"))
        for mode, d in MODES.items():
            named = MODES[plan[name][0].mode] == d
            label = f"{name} {mode}" + (" (the specification's mode)" if named else "")
            model = points.get((name, d))
            if ref is None or model is None:
                verdicts.append(f"MISS {label}: a 10 percent point lies outside the grid, no figure")
                failed |= named
                continue
            gap = model[0] - ref[0]
            if gap <= TARGET_DB:
                verdicts.append(f"PASS {label}: {gap:.3f} dB from belief propagation (target {TARGET_DB} dB)")
            else:
                verdicts.append(f"MISS {label}: {gap:.3f} dB from belief propagation, "
                                f"{gap - TARGET_DB:.3f} dB over the target of {TARGET_DB} dB")
                failed |= named
    print()
    for line in verdicts:
        print(line)
    print(f"bler: done in {time.time() - start:.0f} s")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
