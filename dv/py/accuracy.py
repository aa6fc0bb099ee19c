#!/usr/bin/env python3
# ============================================================================
# accuracy.py : fixed-point against floating-point FER study
# ============================================================================

import argparse
import concurrent.futures
import math
import os
import sys
import time

os.environ.setdefault("OMP_NUM_THREADS", "1")

import numpy as np  # noqa: E402

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import alc_model  # noqa: E402
import float_ref  # noqa: E402

N_COUPLES = 752
ITERATIONS = 6
PROLOGUE = 64
SCALE_ENTRY = 12
TARGET_FER = 1e-2
BATCH = 200
GRID_DB = 0.05
REQUIRED_ERRORS = 100

# mask index, puncturing period and first scan point of each rate
RATES = {"4/5": (1, 4, 3.0), "6/7": (2, 6, 3.5)}

# gap limit, LSB candidates and derm scale of each input width
WIDTHS = {
    6: {"limit": 0.15, "lsbs": (0.25, 0.375, 0.5, 0.75), "lsb_scale": 8},
    4: {"limit": 0.30, "lsbs": (0.75, 1.0, 1.25, 1.5, 2.0), "lsb_scale": 32},
}

REFERENCE = "max-log"


def decoder_names(widths, log_map):
    names = [REFERENCE]
    if log_map:
        names.append("log-MAP")
    for width in widths:
        for window in (32, 64):
            names.append(f"{width}b W={window}")
    return names


def fixed_params(name):
    """Input width and window of a fixed-point decoder name."""
    width, window = name.split()
    return int(width[:-1]), int(window[2:])


# ============================================================================
# Channel
# ============================================================================


def rate_mask(n, period):
    mask = np.zeros((n, 6), dtype=bool)
    mask[:, 0:2] = True
    mask[::period, 2] = True
    mask[::period, 4] = True
    return mask


def point_seed(seed, stage, rate, ebn0_db):
    period = RATES[rate][1]
    return [seed, stage, period, int(round(ebn0_db * 1000))]


class Channel:
    """BPSK over AWGN, LLRs in natural-log units, zero where punctured."""

    def __init__(self, rate, ebn0_db, seed):
        self.code = shared_code()
        self.mask = rate_mask(N_COUPLES, RATES[rate][1])
        self.rng = np.random.default_rng(seed)
        code_rate = 2.0 * N_COUPLES / self.mask.sum()
        self.sigma2 = 1.0 / (2.0 * code_rate * 10.0 ** (ebn0_db / 10.0))

    def frames(self, count):
        info = self.rng.integers(0, 4, (count, N_COUPLES)).astype(np.uint8)
        bits = self.code.encode(info)
        noise = self.rng.normal(0.0, math.sqrt(self.sigma2), bits.shape)
        y = 1.0 - 2.0 * bits + noise
        return info, 2.0 * y / self.sigma2 * self.mask


def quantize(llr, lsb, width):
    """Received value of a demapper that saturates symmetrically."""
    limit = (1 << (width - 1)) - 1
    return np.clip(np.round(llr / lsb), -limit, limit).astype(np.int16)


# ============================================================================
# Decoders
# ============================================================================


class FixedDecoder:
    """Bit-true model fed through its own derm step."""

    def __init__(self, mask_index, width, window, lsb):
        self.model = alc_model.dvbrcs_model(N_COUPLES, mask=mask_index, iterations=ITERATIONS)
        self.model.desc("llr_width", width)
        self.model.desc("lsb_scale", WIDTHS[width]["lsb_scale"])
        self.model.prof("window", window)
        self.model.prof("prologue", PROLOGUE)
        for entry in range(16):
            self.model.prof("scale", SCALE_ENTRY, entry)
        self.model.check_bound(True)
        self.width = width
        self.lsb = lsb
        if self.model.validate() != 0:
            raise RuntimeError("reference profile rejected")

    def frame_errors(self, info, llr):
        rx = quantize(llr, self.lsb, self.width)
        errors = 0
        for f in range(info.shape[0]):
            self.model.set_rx(0, rx[f])
            self.model.derm()
            status = self.model.decode()
            if status != 0:
                raise RuntimeError(f"model status {status:#x}")

            # the model clears its record on every job
            if self.model.result("bound_errors") != 0:
                raise RuntimeError("metric bound violated")
            errors += not np.array_equal(self.model.decisions(N_COUPLES), info[f])
        return errors


class CircularDecoder(float_ref.Decoder):
    """Full circular trellis with cheaper laps and log-sum-exp.

    A repeat lap stops where its metrics meet those of the previous lap
    within the tolerance, because the rest of the lap would reproduce them.
    Decisions match float_ref.Decoder."""

    def __init__(self, code, log_map, scale):
        super().__init__(code, log_map=log_map, scale=scale)
        self.log_map = log_map

    def _combine4(self, x):
        if not self.log_map:
            return super()._combine4(x)
        top = x.max(axis=1)
        return top + np.log(np.exp(x - top[:, None]).sum(axis=1))

    def _forward(self, gamma, start):
        c = self.code
        n = gamma.shape[0]
        alpha = np.zeros((n + 1,) + start.shape)
        g_in = np.ascontiguousarray(gamma[:, c.pred_state, c.pred_z])
        for i in range(max(n - self.lead, 0), n):
            start = self._normalize(self._combine4(start[c.pred_state] + g_in[i]))
        alpha[0] = start
        for i in range(n):
            alpha[i + 1] = self._normalize(self._combine4(alpha[i][c.pred_state] + g_in[i]))
        for lap in range(1, self.max_laps):
            if np.max(np.abs(alpha[n] - alpha[0])) < self.tol:
                break
            alpha[0] = alpha[n]
            for i in range(n):
                new = self._normalize(self._combine4(alpha[i][c.pred_state] + g_in[i]))
                met = np.max(np.abs(new - alpha[i + 1])) < self.tol
                alpha[i + 1] = new
                if met:
                    break
        return alpha

    def _backward(self, gamma, start):
        c = self.code
        n = gamma.shape[0]
        beta = np.zeros((n + 1,) + start.shape)
        for i in range(min(self.lead, n) - 1, -1, -1):
            start = self._normalize(self._combine4(start[c.next] + gamma[i]))
        beta[n] = start
        for i in range(n - 1, -1, -1):
            beta[i] = self._normalize(self._combine4(beta[i + 1][c.next] + gamma[i]))
        for lap in range(1, self.max_laps):
            if np.max(np.abs(beta[0] - beta[n])) < self.tol:
                break
            beta[n] = beta[0]
            for i in range(n - 1, -1, -1):
                new = self._normalize(self._combine4(beta[i + 1][c.next] + gamma[i]))
                met = np.max(np.abs(new - beta[i])) < self.tol
                beta[i] = new
                if met:
                    break
        return beta[1:], beta[0].copy()


class FloatDecoder:
    def __init__(self, log_map, scale):
        self.decoder = CircularDecoder(shared_code(), log_map, scale)

    def frame_errors(self, info, llr):
        dec = self.decoder.decode(llr, ITERATIONS)
        return int((dec != info).any(axis=1).sum())


_cache = {}


def shared_code():
    if "code" not in _cache:
        _cache["code"] = float_ref.dvbrcs(N_COUPLES, *alc_model.DVBRCS_PERM[N_COUPLES])
    return _cache["code"]


def decoder(rate, name, lsb, log_map_scale):
    key = (rate, name, lsb)
    if key not in _cache:
        if name == REFERENCE:
            _cache[key] = FloatDecoder(False, SCALE_ENTRY / 16.0)
        elif name == "log-MAP":
            _cache[key] = FloatDecoder(True, log_map_scale)
        else:
            width, window = fixed_params(name)
            _cache[key] = FixedDecoder(RATES[rate][0], width, window, lsb)
    return _cache[key]


# ============================================================================
# Tasks run by the workers
# ============================================================================


def lsb_sweep(task):
    """Frame errors of each LSB candidate at W = 64 on common frames."""
    rate, width, ebn0_db, frames, seed = task
    channel = Channel(rate, ebn0_db, point_seed(seed, 0, rate, ebn0_db))
    info, llr = channel.frames(frames)
    rows = []
    for lsb in WIDTHS[width]["lsbs"]:
        fixed = FixedDecoder(RATES[rate][0], width, 64, lsb)
        rows.append((lsb, fixed.frame_errors(info, llr)))
    return task, rows


def run_point(rate, name, lsb, ebn0_db, stage, opts, min_errors, max_frames, deadline):
    dec = decoder(rate, name, lsb, opts["log_map_scale"])
    channel = Channel(rate, ebn0_db, point_seed(opts["seed"], stage, rate, ebn0_db))
    frames = 0
    errors = 0
    started = time.time()
    while frames < max_frames and errors < min_errors and time.time() < deadline:
        info, llr = channel.frames(BATCH)
        errors += dec.frame_errors(info, llr)
        frames += BATCH
    return frames, errors, time.time() - started


def scan(task):
    """Coarse points upward until the FER falls below the target."""
    rate, name, lsb, opts, deadline = task
    ebn0_db = RATES[rate][2] - 0.1
    rows = []
    for _ in range(40):
        frames, errors, _ = run_point(rate, name, lsb, ebn0_db, 1, opts, opts["scan_errors"],
                                      opts["scan_frames"], deadline)
        if frames == 0:
            break
        rows.append((ebn0_db, frames, errors))
        above = errors / frames >= TARGET_FER
        if len(rows) == 1 and not above:
            ebn0_db = round(ebn0_db - 0.3, 3)
            rows = []
            continue
        if not above or time.time() > deadline:
            break
        ebn0_db = round(ebn0_db + opts["scan_step"], 3)
    return task, rows


def measure(task):
    rate, name, lsb, ebn0_db, opts, deadline = task
    frames, errors, seconds = run_point(rate, name, lsb, ebn0_db, 2, opts, opts["min_errors"],
                                        opts["max_frames"], deadline)
    return task, (frames, errors, seconds)


# ============================================================================
# Crossing of the target FER
# ============================================================================


def crossing(rows):
    """Eb/N0 at the target FER by log-linear interpolation, with its sigma.

    rows holds (Eb/N0, frames, errors) in increasing Eb/N0. The pair used is
    the first adjacent one that brackets the target."""
    rows = sorted(rows)
    for (x0, n0, e0), (x1, n1, e1) in zip(rows, rows[1:]):
        f0 = max(e0, 0.5) / n0
        f1 = max(e1, 0.5) / n1
        if f0 >= TARGET_FER > e1 / n1:
            span = math.log10(f0) - math.log10(f1)
            t = (math.log10(f0) - math.log10(TARGET_FER)) / span
            at = x0 + t * (x1 - x0)
            slope = span / (x1 - x0)
            spread = math.hypot((1 - t) / math.sqrt(max(e0, 1)), t / math.sqrt(max(e1, 1)))
            return at, math.log10(math.e) * spread / slope, (x0, x1)
    return None, None, None


def grid(x):
    return round(math.floor(x / GRID_DB + 1e-9) * GRID_DB, 3)


# ============================================================================
# Scheduler
# ============================================================================


class Study:
    def __init__(self, opts):
        self.opts = opts
        self.rates = opts["rates"].split(",")
        self.widths = [int(w) for w in opts["widths"].split(",")]
        self.names = decoder_names(self.widths, not opts["no_log_map"])
        self.started = time.time()
        self.deadline = self.started + 60.0 * opts["budget"]
        self.lsb = {}
        self.lsb_rows = {}
        self.scans = {}
        self.points = {(rate, name): {} for rate in self.rates for name in self.names}

    def log(self, text):
        print(f"[{time.time() - self.started:6.0f} s] {text}", flush=True)

    def lsb_of(self, rate, name):
        if name in (REFERENCE, "log-MAP"):
            return None
        return self.lsb[(rate, fixed_params(name)[0])]

    def priority(self, name, ebn0_db):
        """Reference first, then fixed point, then log-MAP, upper points first."""
        rank = 0 if name == REFERENCE else (2 if name == "log-MAP" else 1)
        return (rank, -ebn0_db)

    def run(self, pool):
        # LSB choice
        tasks = []
        for rate in self.rates:
            for width in self.widths:
                if self.opts[f"lsb{width}"] is not None:
                    self.lsb[(rate, width)] = self.opts[f"lsb{width}"]
                else:
                    tasks.append((rate, width, RATES[rate][2], self.opts["lsb_frames"],
                                  self.opts["seed"]))
        for task, rows in pool.map(lsb_sweep, tasks):
            rate, width = task[0], task[1]
            self.lsb_rows[(rate, width)] = rows
            self.lsb[(rate, width)] = min(rows, key=lambda row: row[1])[0]
            self.log(f"rate {rate} {width}-bit LSB sweep " +
                     ", ".join(f"{lsb}: {err}" for lsb, err in rows))

        # coarse scan
        scan_deadline = self.started + 60.0 * self.opts["scan_budget"]
        tasks = [(rate, name, self.lsb_of(rate, name), self.opts, scan_deadline)
                 for rate in self.rates for name in self.names]
        tasks.sort(key=lambda task: 0 if task[1] == "log-MAP" else 1)
        pending = []
        for task, rows in pool.map(scan, tasks):
            rate, name = task[0], task[1]
            self.scans[(rate, name)] = rows
            at, _, _ = crossing(rows)
            self.log(f"rate {rate} {name} scan " +
                     ", ".join(f"{x:.2f}: {e}/{n}" for x, n, e in rows) +
                     ("" if at is None else f" -> {at:.2f} dB"))
            if at is None:
                at = rows[-1][0] if rows else RATES[rate][2]
            low = grid(at - 0.02)
            for x in (low, round(low + 2 * GRID_DB, 3)):
                pending.append((rate, name, x))

        # measured points, extended until each decoder brackets the target
        running = {}
        while pending or running:
            pending.sort(key=lambda p: self.priority(p[1], p[2]))
            while pending and len(running) < self.opts["jobs"]:
                rate, name, x = pending.pop(0)
                if time.time() > self.deadline:
                    self.log(f"rate {rate} {name} {x:.2f} dB: not run, budget spent")
                    continue
                task = (rate, name, self.lsb_of(rate, name), x, self.opts, self.deadline)
                running[pool.submit(measure, task)] = (rate, name, x)
            done, _ = concurrent.futures.wait(
                running, return_when=concurrent.futures.FIRST_COMPLETED)
            for future in done:
                rate, name, x = running.pop(future)
                _, (frames, errors, seconds) = future.result()
                if frames == 0:
                    self.log(f"rate {rate} {name} {x:.2f} dB: not run, budget spent")
                    continue
                self.points[(rate, name)][x] = (frames, errors)
                self.log(f"rate {rate} {name} {x:.2f} dB: {errors} errors in {frames} "
                         f"frames ({seconds:.0f} s)")
                extra = self.extension(rate, name, pending, running)
                if extra is not None and time.time() < self.deadline:
                    pending.append((rate, name, extra))

    def extension(self, rate, name, pending, running):
        """Next point of a decoder whose points do not bracket the target."""
        busy = [p for p in pending if p[:2] == (rate, name)]
        busy += [p for p in running.values() if p[:2] == (rate, name)]
        points = self.points[(rate, name)]
        if busy or len(points) < 2:
            return None
        rows = [(x, n, e) for x, (n, e) in points.items()]
        if crossing(rows)[0] is not None:
            return None
        low, high = min(points), max(points)
        if points[high][1] / points[high][0] >= TARGET_FER:
            return round(high + 2 * GRID_DB, 3)
        return round(low - 2 * GRID_DB, 3)

    # report

    def report(self):
        opts = self.opts
        problems = []
        print()
        print(f"Accuracy study: N = {N_COUPLES}, BPSK over AWGN, {ITERATIONS} iterations, "
              f"scale {SCALE_ENTRY}/16, Lp = {PROLOGUE}, seed {opts['seed']}")
        print(f"Floating point on the full circular trellis: max-log-MAP scale "
              f"{SCALE_ENTRY / 16}, log-MAP scale {opts['log_map_scale']}")
        for width in self.widths:
            limit = (1 << (width - 1)) - 1
            print(f"{width}-bit input: received value round(LLR / LSB) saturated to "
                  f"-{limit} .. {limit}, LLR_WIDTH {width}, LSB_SCALE "
                  f"{WIDTHS[width]['lsb_scale']} ({WIDTHS[width]['lsb_scale'] / 8:g}x) in derm")
        for (rate, width), rows in sorted(self.lsb_rows.items()):
            print(f"LSB sweep rate {rate} {width}-bit, W = 64, {opts['lsb_frames']} frames at "
                  f"{RATES[rate][2]:.2f} dB (frame errors): " +
                  ", ".join(f"{lsb}: {err}" for lsb, err in rows))
        for (rate, width), lsb in sorted(self.lsb.items()):
            print(f"LSB rate {rate} {width}-bit: {lsb} (natural-log LLR units)")

        # measured points
        print()
        print("Measured points")
        print(f"  {'rate':4}  {'decoder':9}  {'Eb/N0':>5}  {'frames':>6}  {'errors':>6}  "
              f"{'FER':>7}")
        for rate in self.rates:
            for name in self.names:
                for x, (frames, errors) in sorted(self.points[(rate, name)].items()):
                    mark = "" if errors >= REQUIRED_ERRORS else "  short"
                    print(f"  {rate:4}  {name:9}  {x:5.2f}  {frames:6d}  {errors:6d}  "
                          f"{errors / frames:7.5f}{mark}")
                    if mark:
                        problems.append(f"rate {rate} {name} {x:.2f} dB short: {errors} "
                                        f"errors in {frames} frames")

        # crossings and gaps
        print()
        print(f"Eb/N0 at FER {TARGET_FER:g}, gap against float max-log-MAP")
        print(f"  {'rate':4}  {'decoder':9}  {'LSB':>5}  {'Eb/N0':>6}  {'sigma':>5}  "
              f"{'gap':>6}  {'limit':>5}  {'errors':>9}  result")
        for rate in self.rates:
            reference, ref_sigma, ref_pair = crossing(self.crossing_rows(rate, REFERENCE))
            ref_ok = ref_pair is not None and self.established(rate, REFERENCE, ref_pair)
            for name in self.names:
                at, sigma, pair = crossing(self.crossing_rows(rate, name))
                lsb = self.lsb_of(rate, name)
                lsb_text = "-" if lsb is None else f"{lsb:g}"
                at_text = "-" if at is None else f"{at:6.2f}"
                sigma_text = "-" if sigma is None else f"{sigma:5.3f}"
                counts = "-" if pair is None else "/".join(
                    str(self.points[(rate, name)][x][1]) for x in pair)
                ok = pair is not None and self.established(rate, name, pair)
                gap_text, limit_text, result = "-", "-", "reference"
                if name not in (REFERENCE, "log-MAP"):
                    limit = WIDTHS[fixed_params(name)[0]]["limit"]
                    limit_text = f"{limit:.2f}"
                    if at is None or reference is None:
                        result = "NOT ESTABLISHED (not bracketed)"
                    else:
                        gap = at - reference
                        gap_text = f"{gap:+6.2f}"
                        result = "PASS" if gap <= limit else "MISS"
                        if not (ok and ref_ok):
                            result = "NOT ESTABLISHED (short point)"
                    if result != "PASS":
                        problems.append(f"rate {rate} {name}: {result}")
                elif name == "log-MAP" and at is not None and reference is not None:
                    gap_text = f"{at - reference:+6.2f}"
                    if not (ok and ref_ok):
                        result = "reference, short point"
                if name in (REFERENCE, "log-MAP") and not ok:
                    problems.append(f"rate {rate} {name}: crossing not established")
                print(f"  {rate:4}  {name:9}  {lsb_text:>5}  {at_text:>6}  {sigma_text:>5}  "
                      f"{gap_text:>6}  {limit_text:>5}  {counts:>9}  {result}")
        print()
        print("sigma is the statistical standard deviation of the crossing; errors are the "
              "frame errors of the two points interpolated.")
        if opts["min_errors"] < REQUIRED_ERRORS:
            problems.append(f"points stop at {opts['min_errors']} errors, fewer than "
                            f"{REQUIRED_ERRORS}")
        for problem in problems:
            print("MISS " + problem if "MISS" in problem else "FAIL " + problem)
        print("accuracy: " + ("PASS" if not problems else "FAIL"))
        return problems

    def crossing_rows(self, rate, name):
        return [(x, n, e) for x, (n, e) in self.points[(rate, name)].items()]

    def established(self, rate, name, pair):
        return all(self.points[(rate, name)][x][1] >= REQUIRED_ERRORS for x in pair)


def main():
    parser = argparse.ArgumentParser(description="fixed-point against float FER study")
    parser.add_argument("--rates", default="4/5,6/7")
    parser.add_argument("--widths", default="6,4")
    parser.add_argument("--lsb6", type=float, default=None, help="6-bit LSB, else swept")
    parser.add_argument("--lsb4", type=float, default=None, help="4-bit LSB, else swept")
    parser.add_argument("--lsb-frames", type=int, default=1500)
    parser.add_argument("--scan-frames", type=int, default=600)
    parser.add_argument("--scan-errors", type=int, default=30)
    parser.add_argument("--scan-step", type=float, default=0.1)
    parser.add_argument("--scan-budget", type=float, default=12.0,
                        help="minutes from the start for the LSB sweep and the scan")
    parser.add_argument("--min-errors", type=int, default=100)
    parser.add_argument("--max-frames", type=int, default=40000)
    parser.add_argument("--budget", type=float, default=55.0,
                        help="minutes from the start after which points stop short")
    parser.add_argument("--log-map-scale", type=float, default=SCALE_ENTRY / 16.0)
    parser.add_argument("--no-log-map", action="store_true")
    parser.add_argument("--seed", type=int, default=752)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    study = Study(vars(args))
    with concurrent.futures.ProcessPoolExecutor(max_workers=args.jobs) as pool:
        study.run(pool)
    problems = study.report()
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
