===========================================
Allalin-CTC decoder arithmetic and schedule
===========================================

Each decoder core runs a windowed max-log-MAP turbo decoder with modulo
state metrics, followed by a tail-biting re-encoder. The rules below fix
every extrinsic, decision, CRC result, re-encoded bit and error count to the
bit. The bit-true C model in ``dv/model`` follows them, and the RTL must
produce the same values. Cycle timing is not defined here, only values and
their order of dependence.

1. Conventions
==============

All arithmetic is two's complement. ``sat(x, m)`` clamps ``x`` to the range
``-m .. m``. ``k`` is a couple index in natural order, ``j`` a couple index in
interleaved order, and ``N`` the number of couples (48 to MAX_COUPLES). A
couple is the bit pair ``(A, B)``, and its value is ``z = 2A + B``.

A channel value ``x`` of a coded bit ``q`` is a log-likelihood ratio
``ln P(q = 0) / P(q = 1)`` in LSB units, so a positive value favours 0.
Inside a core it has 6 bits and lies in ``-31 .. 31``.

The three LLRs of a couple follow the reference paper (Novel DVB-RCS Standard
Turbo Code, section "Starting from BCJR algorithm"). They are defined in the
table below.

.. list-table:: Couple LLRs
   :header-rows: 1

   * - name
     - definition
     - compares ``z = 0`` with
   * - LA
     - ``ln P(A=0, B=0) / P(A=0, B=1)``
     - ``z = 1``
   * - LB
     - ``ln P(A=0, B=0) / P(A=1, B=0)``
     - ``z = 2``
   * - LC
     - ``ln P(A=0, B=0) / P(A=1, B=1)``
     - ``z = 3``

An extrinsic or a-priori LLR has 8 bits and lies in ``-127 .. 127``. A word
of the extrinsic RAMs holds LA in bits 7:0, LB in bits 15:8 and LC in bits
23:16.

2. Constituent code
===================

2.1 Trellis
-----------

The encoder state is ``S = (s1, s2, s3)`` with index ``4 s1 + 2 s2 + s3``.
The profile gives the feedback taps ``f`` (3 bits), the Y taps ``g`` and the W
taps ``h`` (4 bits each) and the trellis period ``p``, which must satisfy
``G^p = I`` for the zero-input state map ``G`` of section 2.2. Validation
does not check this, and for any other ``p`` the re-encoded parity bits, the
end-state flag and the channel error count are undefined. Input couple
``(A, B)`` enters with the DVB-RCS injection: A enters the first adder only,
and B enters all three.

.. code-block:: text

   t   = A ^ B ^ (f[0] & s1) ^ (f[1] & s2) ^ (f[2] & s3)
   S'  = (t, s1 ^ B, s2 ^ B)
   Y   = (g[0] & t) ^ (g[1] & s1) ^ (g[2] & s2) ^ (g[3] & s3)
   W   = (h[0] & t) ^ (h[1] & s1) ^ (h[2] & s2) ^ (h[3] & s3)

Every state has four successors and four predecessors. Whatever the taps,
every state reaches every other in exactly two steps, because ``B`` of the
first step sets ``s3``, ``A`` of the first step sets ``s2`` and ``A`` of the
second sets ``s1``.

The DVB-RCS code is ``f = 3'b101``, ``g = 4'b1101``, ``h = 4'b1001`` and
``p = 7``. Its circulation table, loaded by software, is given in section 8.

2.2 Circular closure
--------------------

Let ``G`` be the zero-input state map and ``S0_N`` the state reached from
state 0 after all ``N`` couples. The circulation state is
``Sc = (I + G^N)^-1 S0_N``. Because ``G^p = I``, it depends only on
``N mod p`` and ``S0_N``, and the profile's table gives it as
``Sc = circ[N mod p][S0_N]``. An encoder started in ``Sc`` ends in ``Sc``.
A row exists only where ``I + G^N`` is invertible, and the row valid bits
say which rows software has loaded.

2.3 Permutation
---------------

Couple ``j`` of the interleaved order is natural couple ``pi(j)``:

.. code-block:: text

   pi(j)   = (P0 * j + Q[j mod 4]) mod N
   swap(j) = swap_en and (j mod 2 = 0)

When ``swap(j)`` holds, the second encoder takes the couple as ``(B, A)``.
The profile holds ``P0`` and ``Q0 .. Q3`` already reduced below ``N``.
Validation accepts only a bijection (the interface specification, section on
validation).

3. Channel and a-priori inputs
==============================

3.1 Channel values
------------------

alc_derm forms each internal channel value from the received values ``x_r``
of the ``R`` replicas (``b``-bit signed, 4 to 8 bits) and the descriptor's
LSB scale ``s`` (0 to 63, in 1/8 steps):

.. code-block:: text

   acc = x_0 + ... + x_(R-1)               full precision
   v   = acc * s
   c   = sign(v) * ((|v| + 4) >> 3)        round half away from zero
   x   = sat(c, 31)

A punctured position has ``x = 0``.

The input RAMs of a job half hold, for couple ``k``, the values
``(A_k, B_k, Y1_k, W1_k)`` of natural couple ``k`` and ``(Y2_k, W2_k)`` of
interleaved couple ``k``. Word ``r`` holds couples ``2r`` and ``2r + 1``,
which alc_derm writes in one cycle.

3.2 Decoder orientation
-----------------------

Decoder 1 works in natural order. Its step ``i`` uses couple ``k = i``:

.. code-block:: text

   (a, b, y, w) = (A_k, B_k, Y1_k, W1_k)
   (LA, LB, LC) = E2[k]                     zero in half-iteration 1

Decoder 2 works in interleaved order. Its step ``i`` uses ``j = i`` and
``k = pi(j)``:

.. code-block:: text

   (a, b)       = (A_k, B_k), exchanged when swap(j)
   (y, w)       = (Y2_j, W2_j)
   (LA, LB, LC) = E1[k], LA and LB exchanged when swap(j)

3.3 A-priori vector
-------------------

The a-priori log-probability vector has four 10-bit entries. In half-
iteration 1 it is all zero. Otherwise:

.. code-block:: text

   v      = (0, -LA, -LB, -LC)
   m      = max(v)
   apr[z] = max(v[z] - m, -217)

3.4 Branch metric
-----------------

For a step with inputs ``(a, b, y, w)`` and vector ``apr``, the branch metric
of input ``z = (A, B)`` from state ``S`` is

.. code-block:: text

   sys[z]    = -(A * a + B * b)
   par[S, z] = -(Y(S, z) * y + W(S, z) * w)
   gamma     = apr[z] + sys[z] + par[S, z]

Over the 32 transitions of one step the a-priori, systematic and parity terms
spread by at most 217, 62 and 62, so the spread ``dG`` of ``gamma`` is at
most 341. The value itself needs 10 bits.

4. State metrics
================

4.1 Recursions
--------------

State metrics are 11-bit unsigned values taken modulo 2048. They are never
normalized. Modulo comparison is

.. code-block:: text

   x >=m y  when  ((x - y) mod 2048) < 1024

and ``maxm`` of a set is its element that is ``>=m`` every other. The
recursions are

.. code-block:: text

   alpha_(i+1)(S') = maxm over (S, z) with S' = next(S, z) of (alpha_i(S) + gamma_i(S, z)) mod 2048
   beta_i(S)       = maxm over z of (beta_(i+1)(next(S, z)) + gamma_i(S, z)) mod 2048

The all-zero vector is the "zero" start metric.

4.2 Bound
---------

The modulo comparison is exact while every set of candidates spans less than
1024. Two-step reachability bounds the spread of any metric vector by
``2 dG``. Each state's metric is at least the best metric two steps before
plus the two smallest branch metrics of those steps, and at most that best
metric plus the two largest. A candidate adds one branch metric to such a
vector, so candidates span at most ``3 dG = 1023``. The clip at -217 keeps
``dG`` at 341, because the systematic and parity terms contribute at most 62
each and leave 217 for the a-priori vector. The prologues start from the
all-zero vector, which is within the bound.

5. Extrinsics and decisions
===========================

At step ``i``, with ``alpha_i``, ``beta_(i+1)`` and the step's inputs, the
metrics are first rebased on state 0 and sign-extended:

.. code-block:: text

   a'(S) = signed11((alpha_i(S) - alpha_i(0)) mod 2048)
   b'(S) = signed11((beta_(i+1)(S) - beta_(i+1)(0)) mod 2048)

Both lie in ``-682 .. 682``. For each input ``z``, with 13-bit arithmetic,

.. code-block:: text

   Qm(z) = max over S of (a'(S) + par[S, z] + b'(next(S, z)))
   E(z)  = Qm(0) - Qm(z)                       z = 1, 2, 3

The extrinsic of half-iteration ``h`` (numbered from 1) uses the scaling entry
``n = scale[(h - 1) / 2]`` (5 bits, in 1/16 steps):

.. code-block:: text

   v    = E(z) * n
   r    = sign(v) * ((|v| + 8) >> 4)          round half away from zero
   L(z) = sat(r, 127)

``(L(1), L(2), L(3))`` are ``(LA, LB, LC)`` in the decoder's orientation.
Decoder 1 writes them to ``E1[k]``. Decoder 2 writes them to ``E2[pi(j)]``,
with LA and LB exchanged when ``swap(j)``.

The decision is the couple of largest a-posteriori metric, the lowest ``z``
on ties:

.. code-block:: text

   P(z)  = apr[z] + sys[z] + Qm(z)
   z_hat = argmax P(z)

Decoder 2 exchanges A and B of ``z_hat`` when ``swap(j)``. Every
half-iteration writes the decision of every couple once, at its natural
address ``k``.

6. Schedule
===========

6.1 Half-iterations
-------------------

A job of ``I`` iterations runs half-iterations ``h = 1 .. 2I``. Odd ``h`` is
decoder 1 and even ``h`` decoder 2. Positions ``i = 0 .. N-1`` are in the
decoder's own order. The window length ``W`` is 32 or 64 and the prologue
length ``Lp`` is 0 to 64, both from the profile. There are
``ceil(N / W)`` windows, and window ``w`` covers positions
``wW .. min((w+1)W, N) - 1``. The last window may be short, and at
``N < W`` there is one window.

Half-iteration 1 starts once every couple of the job is loaded. Loading
writes two couples per cycle and takes at least ``N / 2`` cycles from the
first LLR beat, so on long streams it ends with the beats. After the last
half-iteration the drain reads one couple per cycle for pass 2 of the
re-encoder, the decision and code output and the channel error count, so
it takes at least ``N`` cycles.

Each decoder ``d`` keeps, for the current job, a forward carry
``Ca[d]``, a backward carry ``Cb[d]`` and one boundary vector ``Bd[d][w]``
per window.

6.2 Forward recursion
---------------------

In the first half-iteration of ``d`` (``h = 1`` or ``h = 2``), ``alpha_0`` is
the forward prologue: start from zero and apply the forward step at positions

.. code-block:: text

   (m - Lp) mod N        for m = 0 .. Lp-1

which wraps the circle as often as needed (at ``N = 48`` and ``Lp = 64`` it
covers positions 32 to 47, then 0 to 47). ``Lp = 0`` gives zero. In every
later half-iteration of ``d``, ``alpha_0 = Ca[d]``.

The main pass computes ``alpha_1 .. alpha_N`` and sets ``Ca[d] = alpha_N``
for the next half-iteration of ``d``.

6.3 Backward recursion
----------------------

The last window starts from ``beta_N``. In the first half-iteration of ``d``,
``beta_N`` is the backward prologue: start from zero and apply the backward
step at positions

.. code-block:: text

   (Lp - 1 - m) mod N    for m = 0 .. Lp-1

``Lp = 0`` gives zero. In every later half-iteration, ``beta_N = Cb[d]`` as
it stood when the half-iteration began.

Window ``w`` other than the last starts from ``Bd[d][w+1]``, which is zero in
the first half-iteration of ``d``. Each window runs backward over its
positions, and its final vector ``beta_(wW)`` is stored as ``Bd[d][w]`` for
the next half-iteration of ``d``. Window 0 stores its ``beta_0`` as
``Cb[d]`` as well. The values read in a half-iteration are always those of
the previous half-iteration of the same decoder.

The forward and backward prologues read the same inputs as the main pass of
the same half-iteration, including the a-priori values.

6.4 Early stop
--------------

The descriptor selects the mode:

.. list-table:: Early-stop modes
   :header-rows: 1

   * - mode
     - stop after half-iteration ``h`` when
   * - off
     - never, all ``2I`` half-iterations run
   * - stable
     - ``h >= 2`` and no decision of ``h`` differs from ``h - 1``
   * - CRC
     - the CRC of section 7 passes on the decisions of ``h``
   * - either
     - stable or CRC

On a stop the decisions of ``h`` stand and the record reports ``h``
half-iterations. A job with early stop enabled that runs all ``2I``
half-iterations without meeting the rule at the last one completes with
NOT_CONVERGED.

7. Output
=========

7.1 CRC
-------

The profile gives a length ``L`` (0 to 32), polynomial and initial value.
The CRC covers the final decisions in the order ``A_0, B_0, A_1, B_1, ...``:

.. code-block:: text

   c = init[L-1:0]
   for each bit x:
     f = x ^ c[L-1]
     c = (c << 1) mod 2^L
     if f: c = c ^ poly[L-1:0]
   pass = (c == 0)

Software appends the register of the message, most significant bit first,
as the last ``L`` couple bits of the block. ``L = 0`` disables the check.

7.2 Re-encoder
--------------

Pass 1 runs both encoders from state 0 over the final decisions: encoder 1
on the natural couples, encoder 2 on the interleaved couples
``u_(pi(j))``, exchanged when ``swap(j)``. Each final state selects
``Sc = circ[N mod p][S0_N]``. Pass 2 runs both encoders again from their
``Sc`` and must end in ``Sc``. A mismatch sets the record's end-state error
flag.

The state reached after pass 1 is linear in the couples:

.. code-block:: text

   S0_N = XOR over i of G^((N - 1 - i) mod p) (A_i ^ B_i, B_i, B_i)

so it can be accumulated in any order of ``i``.

The re-encoded couple ``k`` has six bits in stream order
``A_k, B_k, Y1_k, W1_k, Y2_k, W2_k``, where ``Y1, W1`` are encoder 1's
parity at step ``k`` and ``Y2, W2`` encoder 2's parity at step ``j = k``.

7.3 Channel errors
------------------

With re-encoding on, each position that the job's mask marks as transmitted
is compared with the sign of its internal channel value (negative is 1, zero
and positive are 0). The record counts the positions that differ.

8. DVB-RCS reference profile
============================

The tests load DVB-RCS as a profile (Interaction channel for satellite
distribution systems, turbo code section). Nothing of it is built into the
RTL. Its circulation table, indexed by ``N mod 7`` and the final state of pass
1, is:

.. list-table:: DVB-RCS circulation table
   :header-rows: 1

   * - N mod 7
     - S0_N = 0 .. 7
   * - 1
     - 0 6 4 2 7 1 3 5
   * - 2
     - 0 3 7 4 5 6 2 1
   * - 3
     - 0 5 3 6 2 7 1 4
   * - 4
     - 0 4 1 5 6 2 7 3
   * - 5
     - 0 2 5 7 1 3 4 6
   * - 6
     - 0 7 6 1 3 4 5 2

Its permutation swaps every even ``j`` and uses ``Q0 = 1``,
``Q1 = 1 + N/2 + P1``, ``Q2 = 1 + P2`` and ``Q3 = 1 + N/2 + P3``, each
mod ``N``. The two sizes used by the tests are:

.. list-table:: DVB-RCS permutation parameters
   :header-rows: 1

   * - N
     - P0
     - P1
     - P2
     - P3
   * - 48
     - 11
     - 24
     - 0
     - 24
   * - 752
     - 19
     - 376
     - 224
     - 600

Rate 1/3 transmits every value. Rate 4/5 transmits A and B always and Y1
and Y2 on one couple in four (period 4, phase 0), with no W. Rate 6/7 does
the same on one couple in six (period 6, phase 0).
