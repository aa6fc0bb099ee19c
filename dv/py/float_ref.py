# ============================================================================
# float_ref.py : floating-point circular turbo decoder reference
# ============================================================================

import numpy as np

STATES = 8
STREAM_A, STREAM_B, STREAM_Y1, STREAM_W1, STREAM_Y2, STREAM_W2 = range(6)


# ============================================================================
# Code
# ============================================================================


class Code:
    """Constituent trellis and permutation of one profile at one N."""

    def __init__(self, n, fb_taps, y_taps, w_taps, p0, q, swap_en):
        self.n = n
        self.next = np.zeros((STATES, 4), dtype=np.int64)
        self.y = np.zeros((STATES, 4), dtype=np.int64)
        self.w = np.zeros((STATES, 4), dtype=np.int64)
        for state in range(STATES):
            s1, s2, s3 = (state >> 2) & 1, (state >> 1) & 1, state & 1
            for z in range(4):
                a, b = (z >> 1) & 1, z & 1
                t = a ^ b ^ (fb_taps & 1 & s1) ^ ((fb_taps >> 1) & 1 & s2) \
                    ^ ((fb_taps >> 2) & 1 & s3)
                self.next[state, z] = (t << 2) | ((s1 ^ b) << 1) | (s2 ^ b)
                self.y[state, z] = parity(y_taps, t, s1, s2, s3)
                self.w[state, z] = parity(w_taps, t, s1, s2, s3)

        # incoming branches of each state, one per couple value
        self.pred_state = np.zeros((STATES, 4), dtype=np.int64)
        self.pred_z = np.zeros((STATES, 4), dtype=np.int64)
        count = np.zeros(STATES, dtype=np.int64)
        for state in range(STATES):
            for z in range(4):
                nxt = self.next[state, z]
                self.pred_state[nxt, count[nxt]] = state
                self.pred_z[nxt, count[nxt]] = z
                count[nxt] += 1

        j = np.arange(n)
        self.pi = (p0 * j + np.asarray(q)[j % 4]) % n
        self.swap = (j % 2 == 0) if swap_en else np.zeros(n, dtype=bool)
        self.bit_a = np.array([0, 0, 1, 1])
        self.bit_b = np.array([0, 1, 0, 1])

    def encode(self, info):
        """Tail-biting encode of couples (frames, n); returns bits (frames, n, 6)."""
        frames, n = info.shape
        inter = info[:, self.pi]
        inter = np.where(self.swap, ((inter & 1) << 1) | (inter >> 1), inter)
        bits = np.zeros((frames, n, 6), dtype=np.uint8)
        bits[:, :, STREAM_A] = info >> 1
        bits[:, :, STREAM_B] = info & 1
        for enc, couples in enumerate((info, inter)):
            state = np.zeros(frames, dtype=np.int64)
            for k in range(n):
                state = self.next[state, couples[:, k]]
            start = self.circulation(state)
            state = start
            for k in range(n):
                bits[:, k, STREAM_Y1 + 2 * enc] = self.y[state, couples[:, k]]
                bits[:, k, STREAM_W1 + 2 * enc] = self.w[state, couples[:, k]]
                state = self.next[state, couples[:, k]]
            assert np.array_equal(state, start), "encoder did not close the circle"
        return bits

    def circulation(self, s0n):
        """Sc with Sc ^ G^N Sc = S0_N, found by search over the eight states."""
        table = np.zeros(STATES, dtype=np.int64)
        for sc in range(STATES):
            state = sc
            for _ in range(self.n):
                state = self.next[state, 0]
            table[state ^ sc] = sc
        return table[s0n]


def parity(taps, t, s1, s2, s3):
    return (taps & 1 & t) ^ ((taps >> 1) & 1 & s1) ^ ((taps >> 2) & 1 & s2) \
        ^ ((taps >> 3) & 1 & s3)


def dvbrcs(n, p0, p1, p2, p3):
    q = [1 % n, (1 + n // 2 + p1) % n, (1 + p2) % n, (1 + n // 2 + p3) % n]
    return Code(n, 0x5, 0xD, 0x9, p0 % n, q, True)


# ============================================================================
# Max and max* of two arrays
# ============================================================================


def pair_max(x, y):
    return np.maximum(x, y)


def pair_logsum(x, y):
    return np.logaddexp(x, y)


# ============================================================================
# Decoder
# ============================================================================


class Decoder:
    """Turbo decoder vectorized over frames.

    By default each recursion covers the full circular trellis. It guesses
    its start by running over the last few steps of the circle, then laps the
    circle until the start vector repeats, so the result is the exact
    circular solution. With a window length the decoder instead follows the
    windowed schedule of the fixed-point decoder (prologues in each decoder's
    first half-iteration, carried metrics later) in floating point, which
    separates the cost of the windows from that of quantization. Arrays keep
    the frame index last, so that every trellis step works on contiguous
    memory."""

    def __init__(self, code, log_map=False, scale=0.75, max_laps=8, tol=1e-6, lead=96,
                 window=None, prologue=64):
        self.code = code
        self.lead = lead
        self.window = window
        self.prologue = prologue
        self.pair = pair_logsum if log_map else pair_max
        self.scale = scale
        self.max_laps = max_laps
        self.tol = tol
        self.laps = []

    def _combine4(self, x):
        """Combine over axis 1 of (rows, 4, frames)."""
        return self.pair(self.pair(x[:, 0], x[:, 1]), self.pair(x[:, 2], x[:, 3]))

    def _normalize(self, vec):
        """Subtract state 0, which keeps max-log and log-MAP metrics bounded."""
        return vec - vec[0]

    def _forward(self, gamma, start):
        c = self.code
        n = gamma.shape[0]
        alpha = np.zeros((n + 1,) + start.shape)
        g_in = np.ascontiguousarray(gamma[:, c.pred_state, c.pred_z])
        for i in range(max(n - self.lead, 0), n):
            start = self._normalize(self._combine4(start[c.pred_state] + g_in[i]))
        for lap in range(self.max_laps):
            alpha[0] = start
            for i in range(n):
                cand = alpha[i][c.pred_state] + g_in[i]
                alpha[i + 1] = self._normalize(self._combine4(cand))
            done = np.max(np.abs(alpha[n] - start)) < self.tol
            start = alpha[n].copy()
            if done:
                break
        self.laps.append(lap + 1)
        return alpha

    def _backward(self, gamma, start):
        c = self.code
        n = gamma.shape[0]
        beta = np.zeros((n + 1,) + start.shape)
        for i in range(min(self.lead, n) - 1, -1, -1):
            start = self._normalize(self._combine4(start[c.next] + gamma[i]))
        for lap in range(self.max_laps):
            beta[n] = start
            for i in range(n - 1, -1, -1):
                cand = beta[i + 1][c.next] + gamma[i]
                beta[i] = self._normalize(self._combine4(cand))
            done = np.max(np.abs(beta[0] - start)) < self.tol
            start = beta[0].copy()
            if done:
                break
        self.laps.append(lap + 1)
        return beta[1:], beta[0].copy()

    # windowed schedule

    def _forward_windowed(self, gamma, carry, first):
        c = self.code
        n = gamma.shape[0]
        g_in = np.ascontiguousarray(gamma[:, c.pred_state, c.pred_z])
        alpha = np.zeros((n + 1,) + carry.shape)
        if first:
            start = np.zeros_like(carry)
            for m in range(self.prologue):
                i = (m - self.prologue) % n
                start = self._normalize(self._combine4(start[c.pred_state] + g_in[i]))
        else:
            start = carry
        alpha[0] = start
        for i in range(n):
            alpha[i + 1] = self._normalize(self._combine4(alpha[i][c.pred_state] + g_in[i]))
        return alpha

    def _backward_windowed(self, gamma, carry, boundary, first):
        """Returns the beta used at each step, the new carry and boundaries."""
        c = self.code
        n = gamma.shape[0]
        used = np.zeros((n,) + carry.shape)
        windows = (n + self.window - 1) // self.window
        if first:
            end_vec = np.zeros_like(carry)
            for m in range(self.prologue):
                i = (self.prologue - 1 - m) % n
                end_vec = self._normalize(self._combine4(end_vec[c.next] + gamma[i]))
        else:
            end_vec = carry
        new_boundary = np.zeros((windows,) + carry.shape)
        for w in range(windows):
            lo = w * self.window
            hi = min(lo + self.window, n)
            if w == windows - 1:
                vec = end_vec
            elif first:
                vec = np.zeros_like(carry)
            else:
                vec = boundary[w + 1]
            for i in range(hi - 1, lo - 1, -1):
                used[i] = vec
                vec = self._normalize(self._combine4(vec[c.next] + gamma[i]))
            new_boundary[w] = vec
        return used, new_boundary[0].copy(), new_boundary

    def decode(self, llr, iterations, scales=None, keep=False):
        """llr (frames, n, 6) float, Y2 and W2 at interleaved index.

        Returns the decisions (frames, n) after the last half-iteration, and
        with keep the decisions of every half-iteration as well."""
        c = self.code
        frames, n, _ = llr.shape
        pi, swap = c.pi, c.swap
        x = np.ascontiguousarray(np.transpose(llr, (1, 2, 0)))
        bit_a = c.bit_a[:, None]
        bit_b = c.bit_b[:, None]
        sw = swap[:, None]
        ext = [np.zeros((n, 3, frames)), np.zeros((n, 3, frames))]
        start_alpha = [np.zeros((STATES, frames)), np.zeros((STATES, frames))]
        start_beta = [np.zeros((STATES, frames)), np.zeros((STATES, frames))]
        boundary = [None, None]
        history = []
        dec = None
        for h in range(1, 2 * iterations + 1):
            d = (h - 1) % 2
            scale = self.scale if scales is None else scales[(h - 1) // 2]
            if d == 0:
                a, b = x[:, STREAM_A], x[:, STREAM_B]
                y, w = x[:, STREAM_Y1], x[:, STREAM_W1]
                prior = ext[1]
            else:
                a_nat, b_nat = x[pi, STREAM_A], x[pi, STREAM_B]
                a, b = np.where(sw, b_nat, a_nat), np.where(sw, a_nat, b_nat)
                y, w = x[:, STREAM_Y2], x[:, STREAM_W2]
                e = ext[0][pi]
                prior = np.stack([np.where(sw, e[:, 1], e[:, 0]),
                                  np.where(sw, e[:, 0], e[:, 1]), e[:, 2]], axis=1)

            # a-priori log-probabilities of z = 0..3, relative to z = 0
            apr = np.concatenate([np.zeros((n, 1, frames)), -prior], axis=1)

            # branch metrics (n, state, z, frames)
            sys = -(bit_a[None] * a[:, None] + bit_b[None] * b[:, None])
            par = -(c.y[None, :, :, None] * y[:, None, None]
                    + c.w[None, :, :, None] * w[:, None, None])
            gamma = (apr + sys)[:, None] + par

            if self.window is None:
                alpha = self._forward(gamma, start_alpha[d])
                beta_used, start_beta[d] = self._backward(gamma, start_beta[d])
            else:
                first = h <= 2
                alpha = self._forward_windowed(gamma, start_alpha[d], first)
                beta_used, start_beta[d], boundary[d] = self._backward_windowed(
                    gamma, start_beta[d], boundary[d], first)
            start_alpha[d] = alpha[n].copy()

            # couple metrics (n, z, frames), extrinsics and decisions
            q = alpha[:n, :, None] + par + beta_used[:, c.next]
            qm = q[:, 0]
            for state in range(1, STATES):
                qm = self.pair(qm, q[:, state])
            e_out = scale * (qm[:, :1] - qm[:, 1:])
            z_hat = np.argmax(apr + sys + qm, axis=1)
            if d == 0:
                ext[0] = e_out
                dec = z_hat
            else:
                e_nat = np.stack([np.where(sw, e_out[:, 1], e_out[:, 0]),
                                  np.where(sw, e_out[:, 0], e_out[:, 1]), e_out[:, 2]], axis=1)
                z_nat = np.where(sw, ((z_hat & 1) << 1) | (z_hat >> 1), z_hat)
                ext[1] = np.zeros_like(e_nat)
                ext[1][pi] = e_nat
                dec = np.zeros_like(z_nat)
                dec[pi] = z_nat
            if keep:
                history.append(dec.T.copy())
        return (dec.T.copy(), history) if keep else dec.T.copy()
