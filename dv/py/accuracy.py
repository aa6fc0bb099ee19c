#!/usr/bin/env python3
# ============================================================================
# accuracy.py : fixed-point against floating-point FER probe
# ============================================================================

import argparse
import multiprocessing
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import alc_model  # noqa: E402
import float_ref  # noqa: E402

N_COUPLES = 752
ITERATIONS = 6
SCALE_ENTRY = 12
TARGET_FER = 1e-2
GAP_LIMIT_DB = 0.15
RATES = {"4/5": (1, 4, 3.0), "6/7": (2, 6, 3.5)}
LSB_CANDIDATES = (0.25, 0.375, 0.5, 0.75)


# ============================================================================
# Channel
# ============================================================================


def rate_mask(n, period):
    mask = np.zeros((n, 6), dtype=bool)
    mask[:, 0:2] = True
    mask[::period, 2] = True
    mask[::period, 4] = True
    return mask


def frames_at(rng, code, mask, ebn0_db, count):
    """Information couples and channel LLRs of BPSK over AWGN."""
    info = rng.integers(0, 4, (count, code.n)).astype(np.uint8)
    bits = code.encode(info)
    rate = 2.0 * code.n / mask.sum()
    sigma2 = 1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0))
    y = 1.0 - 2.0 * bits + rng.normal(0.0, np.sqrt(sigma2), bits.shape)
    return info, 2.0 * y / sigma2 * mask


def quantize(llr, lsb):
    """6-bit channel value, LSB in natural-log LLR units."""
    return np.clip(np.round(llr / lsb), -31, 31).astype(np.int8)


# ============================================================================
# Decoders
# ============================================================================


class FixedDecoder:
    def __init__(self, mask_index, window, lsb):
        self.model = alc_model.dvbrcs_model(N_COUPLES, mask=mask_index, iterations=ITERATIONS)
        self.model.prof("window", window)
        self.model.prof("prologue", 64)
        for entry in range(16):
            self.model.prof("scale", SCALE_ENTRY, entry)
        self.model.check_bound(True)
        self.lsb = lsb
        if self.model.validate() != 0:
            raise RuntimeError("reference profile rejected")

    def frame_errors(self, info, llr):
        chan = quantize(llr, self.lsb)
        errors = 0
        for f in range(info.shape[0]):
            self.model.set_chan(chan[f])
            self.model.decode()
            errors += not np.array_equal(self.model.decisions(N_COUPLES), info[f])
        if self.model.result("bound_errors") != 0:
            raise RuntimeError("metric bound violated")
        return errors


class FloatDecoder:
    def __init__(self, code, log_map=False, window=None):
        scale = 1.0 if log_map else SCALE_ENTRY / 16.0
        self.decoder = float_ref.Decoder(code, log_map=log_map, scale=scale, window=window,
                                         prologue=64)

    def frame_errors(self, info, llr):
        dec = self.decoder.decode(llr, ITERATIONS)
        return int((dec != info).any(axis=1).sum())


# ============================================================================
# Sweep of one rate
# ============================================================================


def crossing(rows):
    """Eb/N0 where FER falls through the target, by log-linear interpolation.

    A point without errors counts as half an error, so that the crossing
    stays defined. The second value tells whether that estimate was used."""
    for (x0, n0, e0), (x1, n1, e1) in zip(rows, rows[1:]):
        f0 = e0 / n0
        f1 = max(e1, 0.5) / n1
        if f0 >= TARGET_FER > e1 / n1:
            t = (np.log10(f0) - np.log10(TARGET_FER)) / (np.log10(f0) - np.log10(f1))
            return x0 + t * (x1 - x0), e1 == 0
    return None, False


def sweep_rate(args):
    rate, opts = args
    mask_index, period, start_db = RATES[rate]
    start_db += opts["start_offset"]
    rng = np.random.default_rng(opts["seed"] + period)
    code = float_ref.dvbrcs(N_COUPLES, *alc_model.DVBRCS_PERM[N_COUPLES])
    mask = rate_mask(N_COUPLES, period)
    log = []

    # LSB sweep at the starting point, W = 64
    lsb = opts["lsb"]
    lsb_table = []
    if lsb is None:
        info, llr = frames_at(rng, code, mask, start_db, opts["lsb_frames"])
        for candidate in LSB_CANDIDATES:
            errors = FixedDecoder(mask_index, 64, candidate).frame_errors(info, llr)
            lsb_table.append((candidate, opts["lsb_frames"], errors))
        lsb = min(lsb_table, key=lambda row: row[2])[0]

    decoders = {
        "float": FloatDecoder(code),
        "W=32": FixedDecoder(mask_index, 32, lsb),
        "W=64": FixedDecoder(mask_index, 64, lsb),
    }
    if opts["windowed_float"]:
        decoders["float W=32"] = FloatDecoder(code, window=32)
        decoders["float W=64"] = FloatDecoder(code, window=64)
    if opts["log_map"]:
        decoders["log-MAP"] = FloatDecoder(code, log_map=True)

    # points upward from the start until every decoder is below the target
    results = {name: [] for name in decoders}
    ebn0 = start_db
    started = time.time()
    while True:
        frames = 0
        errors = {name: 0 for name in decoders}
        while frames < opts["max_frames"]:
            info, llr = frames_at(rng, code, mask, ebn0, opts["batch"])
            for name, decoder in decoders.items():
                errors[name] += decoder.frame_errors(info, llr)
            frames += opts["batch"]
            if min(errors.values()) >= opts["target_errors"]:
                break
        for name in decoders:
            results[name].append((ebn0, frames, errors[name]))
        log.append(f"rate {rate} {ebn0:.2f} dB {frames} frames " +
                   " ".join(f"{name} {errors[name]}" for name in decoders) +
                   f" ({time.time() - started:.0f} s)")
        print(log[-1], flush=True)
        fers = [errors[name] / frames for name in decoders]
        if max(fers) < TARGET_FER or ebn0 >= start_db + opts["span"]:
            break
        ebn0 = round(ebn0 + opts["step"], 3)

    return {"rate": rate, "lsb": lsb, "lsb_table": lsb_table, "results": results}


# ============================================================================
# Report
# ============================================================================


def report(outcomes):
    misses = []
    print()
    print("Accuracy probe: N = 752, BPSK over AWGN, 6 iterations, scale 12/16, Lp = 64")
    for out in outcomes:
        print()
        print(f"Rate {out['rate']}, 6-bit channel values, LSB {out['lsb']} (LLR units)")
        if out["lsb_table"]:
            print("  LSB sweep at W = 64: " + ", ".join(
                f"{lsb}: {err}/{frames}" for lsb, frames, err in out["lsb_table"]))
        names = list(out["results"])
        print("  Eb/N0   frames  " + "  ".join(f"{name:>12}" for name in names))
        print("                  " + "  ".join(f"{'errors   FER':>12}" for name in names))
        rows = len(out["results"][names[0]])
        for row in range(rows):
            ebn0, frames, _ = out["results"][names[0]][row]
            cells = []
            for name in names:
                errors = out["results"][name][row][2]
                cells.append(f"{errors:5d} {errors / frames:6.4f}")
            print(f"  {ebn0:5.2f}  {frames:7d}  " + "  ".join(f"{c:>12}" for c in cells))
        reference, _ = crossing(out["results"]["float"])
        for name in names:
            at, estimated = crossing(out["results"][name])
            text = "not bracketed" if at is None else f"{at:.2f} dB"
            if estimated:
                text += " (upper point without errors)"
            gap = ""
            fixed = name.startswith("W=")
            if fixed and (at is None or reference is None):
                misses.append(f"rate {out['rate']} {name}: FER {TARGET_FER} not bracketed")
            elif at is not None and reference is not None and name != "float":
                gap_db = at - reference
                gap = f", gap {gap_db:+.2f} dB"
                if fixed and gap_db > GAP_LIMIT_DB:
                    misses.append(f"rate {out['rate']} {name}: gap {gap_db:.2f} dB "
                                  f"above {GAP_LIMIT_DB} dB")
            print(f"  {name}: FER {TARGET_FER} at {text}{gap}")
    print()
    for miss in misses:
        print("MISS " + miss)
    print("Frame errors per point are counted above; points below 100 errors are "
          "statistically weak.")
    return misses


def main():
    parser = argparse.ArgumentParser(description="fixed-point against float FER probe")
    parser.add_argument("--lsb", type=float, default=None, help="fixed LSB, else swept")
    parser.add_argument("--lsb-frames", type=int, default=1500)
    parser.add_argument("--max-frames", type=int, default=8000)
    parser.add_argument("--target-errors", type=int, default=100)
    parser.add_argument("--batch", type=int, default=250)
    parser.add_argument("--step", type=float, default=0.25)
    parser.add_argument("--start-offset", type=float, default=0.0,
                        help="dB added to the first point of each rate")
    parser.add_argument("--span", type=float, default=2.0)
    parser.add_argument("--seed", type=int, default=752)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--log-map", action="store_true", help="add a float log-MAP column")
    parser.add_argument("--windowed-float", action="store_true",
                        help="add float columns on the windowed schedule")
    parser.add_argument("--rates", default="4/5,6/7")
    args = parser.parse_args()
    opts = vars(args)
    rates = args.rates.split(",")
    with multiprocessing.Pool(min(args.jobs, len(rates))) as pool:
        outcomes = pool.map(sweep_rate, [(rate, opts) for rate in rates])
    report(outcomes)
    return 0


if __name__ == "__main__":
    sys.exit(main())
