#!/usr/bin/env python3
# ============================================================================
# float_check.py : model against the floating-point reference
# ============================================================================

import os
import signal
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import alc_model  # noqa: E402
import float_ref  # noqa: E402

WATCHDOG_SECONDS = 240

failures = []


def check(cond, text):
    print(("ok   " if cond else "FAIL ") + text)
    if not cond:
        failures.append(text)


def timeout(signum, frame):
    print(f"FAIL float_check: watchdog after {WATCHDOG_SECONDS} s")
    sys.exit(1)


# ============================================================================
# Stimulus
# ============================================================================


def rate_mask(n, rate):
    mask = np.zeros((n, 6), dtype=bool)
    if rate == "1/3":
        mask[:] = True
        return mask
    period = 4 if rate == "4/5" else 6
    mask[:, 0:2] = True
    mask[::period, 2] = True
    mask[::period, 4] = True
    return mask


def awgn_llr(rng, bits, mask, ebn0_db):
    rate = 2 * bits.shape[1] / mask.sum()
    sigma2 = 1.0 / (2.0 * rate * 10.0 ** (ebn0_db / 10.0))
    y = 1.0 - 2.0 * bits + rng.normal(0.0, np.sqrt(sigma2), bits.shape)
    return 2.0 * y / sigma2 * mask


def quantize(llr, lsb):
    return np.clip(np.round(llr / lsb), -31, 31).astype(np.int8)


def noisy_frames(rng, n, rate, mask, window, frames, ebn0_db):
    code = float_ref.dvbrcs(n, *alc_model.DVBRCS_PERM[n])
    model = alc_model.dvbrcs_model(n, mask=mask, iterations=6)
    model.prof("window", window)
    info = rng.integers(0, 4, (frames, n)).astype(np.uint8)
    llr = awgn_llr(rng, code.encode(info), rate_mask(n, rate), ebn0_db)
    return code, model, info, llr


def fixed_decode(model, chan, n):
    out = np.zeros((chan.shape[0], n), dtype=np.uint8)
    for f in range(chan.shape[0]):
        model.set_chan(chan[f])
        model.decode()
        out[f] = model.decisions(n)
    return out


# ============================================================================
# Checks
# ============================================================================


def check_encoders(rng):
    for n in (48, 752):
        code = float_ref.dvbrcs(n, *alc_model.DVBRCS_PERM[n])
        model = alc_model.dvbrcs_model(n)
        info = rng.integers(0, 4, (4, n)).astype(np.uint8)
        ref = code.encode(info)
        same = all(np.array_equal(model.encode(info[f]), ref[f]) for f in range(4))
        check(same, f"N = {n}: model and reference encoders agree")


def check_derm(rng):
    n = 752
    model = alc_model.dvbrcs_model(n, mask=1)
    values = rng.integers(-32, 32, (n, 6)).astype(np.int16)
    model.set_rx(0, values)
    model.derm()
    expect = np.where(rate_mask(n, "4/5"), np.clip(values, -31, 31), 0)
    check(np.array_equal(model.chan(n), expect), "derm at unit scale equals saturated input")


def check_noiseless(rng):
    n = 752
    code = float_ref.dvbrcs(n, *alc_model.DVBRCS_PERM[n])
    info = rng.integers(0, 4, (8, n)).astype(np.uint8)
    mask = rate_mask(n, "6/7")
    llr = (1.0 - 2.0 * code.encode(info)) * 4.0 * mask
    for log_map in (False, True):
        dec = float_ref.Decoder(code, log_map=log_map).decode(llr, 1)
        name = "log-MAP" if log_map else "max-log-MAP"
        check(np.array_equal(dec, info),
              f"float {name} decodes noiseless rate 6/7 in one iteration")


def check_noisy(rng):
    # single window: only quantization separates the two decoders
    n = 48
    frames = 600
    code, model, info, llr = noisy_frames(rng, n, "1/3", 0, 64, frames, 1.5)
    ref = float_ref.Decoder(code).decode(llr, 6)
    fixed = fixed_decode(model, quantize(llr, 0.25), n)
    ref_fe = int((ref != info).any(axis=1).sum())
    fixed_fe = int((fixed != info).any(axis=1).sum())
    agree = float(np.mean((ref == fixed).all(axis=1)))
    print(f"     N = 48, 1.5 dB, {frames} frames: frame errors float {ref_fe}, fixed {fixed_fe}, "
          f"identical frames {agree:.3f}")
    check(fixed_fe <= 1.6 * ref_fe + 5, "N = 48 fixed-point frame errors close to float")
    check(agree >= 0.9, "N = 48 decisions mostly identical")
    check(model.result("bound_errors") == 0, "metric bound held")

    # windows at N = 752 and rate 4/5
    n = 752
    frames = 48
    code, model, info, llr = noisy_frames(rng, n, "4/5", 1, 64, frames, 2.8)
    ref = float_ref.Decoder(code).decode(llr, 6)
    fixed = fixed_decode(model, quantize(llr, 0.5), n)
    ref_ce = int((ref != info).sum())
    fixed_ce = int((fixed != info).sum())
    print(f"     N = 752, 4/5, 2.8 dB, {frames} frames: couple errors float {ref_ce}, "
          f"fixed {fixed_ce}")
    check(fixed_ce <= 2 * ref_ce + 40, "N = 752 fixed-point couple errors close to float")

    # the float decoder on the windowed schedule tracks the model more closely
    lsb = 0.375
    frames = 64
    code, model, info, llr = noisy_frames(rng, n, "6/7", 2, 32, frames, 3.5)
    chan = quantize(llr, lsb)
    fixed = fixed_decode(model, chan, n)
    windowed = float_ref.Decoder(code, window=32).decode(chan * lsb, 6)
    circular = float_ref.Decoder(code).decode(chan * lsb, 6)
    near = int((fixed != windowed).sum())
    far = int((fixed != circular).sum())
    print(f"     N = 752, 6/7, 3.5 dB, {frames} frames: couples differing from float "
          f"windowed {near}, circular {far}")
    check(near < far, "W = 32 model closer to the windowed float schedule")


# ============================================================================
# Main
# ============================================================================


def main():
    signal.signal(signal.SIGALRM, timeout)
    signal.alarm(WATCHDOG_SECONDS)
    rng = np.random.default_rng(20261220)
    check_encoders(rng)
    check_derm(rng)
    check_noiseless(rng)
    check_noisy(rng)
    if failures:
        print(f"FAIL float_check: {len(failures)} checks failed")
        return 1
    print("PASS float_check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
