Algorithm
=========

This chapter fixes the arithmetic of Trogon-CPE bit for bit. The bit-true
reference model is written from it, and every output symbol, pilot mark and
flag of the RTL must equal the model's. Where the text says "symbol n" it means
the symbol at position n of the stream of one polarization. The two
polarizations are called X (p = 0) and Y (p = 1).

Numbers and rounding
--------------------

All values are two's complement integers. The following operators are used
throughout.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Operator
     - Meaning
   * - ``x >>> k``
     - Arithmetic shift right, which rounds toward minus infinity.
   * - ``RND(x, k)``
     - ``(x + 2^(k-1)) >>> k`` for k > 0, so a tie rounds up.
   * - ``SAT(x, w)``
     - Clamp to the range of a w-bit signed number.
   * - ``WRAP(x)``
     - The 12-bit two's complement value of x, that is x modulo 4096 mapped
       to -2048 to 2047.
   * - ``CLAMP(x, a)``
     - Clamp to -a to +a.

Phases are 12-bit turns, one unit being 2 pi / 4096, and wrap modulo 4096.
The NCO keeps 24-bit phase and increment, one unit being 2 pi / 2^24.
Rotation angles of the blind phase search and of the final derotation are
counted in pi/64 steps.

Framing and pilots
------------------

Positions. Symbol positions count from lane 0 of a superframe-start word.
Lane i of a word whose first symbol has position P holds position P + i. The
position advances by LANES on every valid word and restarts at 0 on every
superframe-start word. A word is framed when a superframe-start word has been
received since the last datapath reset. Words before that are unframed: they
hold no pilots, carry no pilot marks and are derotated by the NCO alone.

Pilot lanes. With spacing S (32, 64 or 128) and effective offset
O = OFFSET mod S, the symbol at position n is a pilot when n mod S = O. Both
polarizations have pilots at the same positions, and a word carries one pilot
mark per lane. The k-th pilot of a word, counted from lane 0, uses pilot slot
k. A word has at most max(1, LANES / 32) slots.

Pilot values. Each polarization has a Galois LFSR with the common 32-bit tap
mask T and its own seed. One step is::

    out   = s[0]
    s     = (s >> 1) ^ (out ? T : 0)

On every superframe-start word the state is loaded with the seed of the
polarization before the word's pilots are served. The pilots of a word take
the outputs of consecutive steps in lane order: pilot slot k uses the outputs
of steps 2k (bit b0) and 2k + 1 (bit b1), counted from the state at the start
of the word, and the state then advances by two steps per pilot of the word.
The known pilot value is the 2-bit code {b1, b0}, and the pilot symbol is
I = (b0 ? -36 : +36), Q = (b1 ? -36 : +36). A zero seed gives all pilots
the code 0.

Quadrants. Quadrant numbers run counter-clockwise: quadrant 0 holds I >= 0
and Q >= 0, quadrant 1 holds I < 0 and Q >= 0, quadrant 2 holds I < 0 and
Q < 0, quadrant 3 holds I >= 0 and Q < 0. The known pilot code {b1, b0}
lies in quadrant 0, 1, 2 or 3 for codes 00, 01, 11 and 10.

Context, cuts and restarts
--------------------------

Every unit that looks at other words than the one it processes follows one
visibility rule, so the model needs nothing beyond the valid words, their
superframe flags and the configuration writes.

A restart word is a valid superframe-start word at which any of the following
holds: it is the first superframe-start word since the datapath reset, a
commit is taken on it, or its position before the restart of the count is not
a multiple of S (possible only when LANES < S). Context never crosses a
restart word. Context is the last pilot product, the last estimate, the
unwrap and slip state, the trailing BPS sums and the lock window count.

A word has its cut-after flag set when the clock after it carries no valid
word or carries a restart word.

From word w, symbol m in word w' of the same restart segment is visible when
w' <= w, or when w' > w and none of the words w to w' - 1 has its cut-after
flag set. Symbols of other restart segments are never visible. Backward
context therefore survives gaps, while look-ahead ends at the first gap.

Every look-ahead below reaches at most 255 symbols beyond the word's last
symbol, and the pipeline holds enough words for that at every LANES, so the
rule alone decides what a word sees.

NCO
---

The NCO is defined on valid words, counted by their sequence number m from 0
after the datapath reset. base(0) = 0 and
base(m + 1) = (base(m) + LANES * inc(m)) mod 2^24. The 24-bit phase of lane i
of word m is base(m) + i * inc(m) modulo 2^24, and its 12-bit phase is::

    nco(m, i) = ((base(m) + i * inc(m) + 2^11) >> 12) mod 4096

The increment inc(m) comes from the frequency loop described below.

Sine and cosine
---------------

A 12-bit phase phi is reduced to a 10-bit table phase
t = ((phi + 2) >> 2) mod 1024. Its top two bits are the quadrant qd and its
low eight bits the index j. The quarter-wave table has 257 entries
QW[j] = round(1023 * sin(pi * j / 512)), j = 0 to 256, each 10 bits unsigned.

.. list-table::
   :header-rows: 1

   * - qd
     - COS(phi)
     - SIN(phi)
   * - 0
     - QW[256 - j]
     - QW[j]
   * - 1
     - -QW[j]
     - QW[256 - j]
   * - 2
     - -QW[256 - j]
     - -QW[j]
   * - 3
     - QW[j]
     - -QW[256 - j]

COS and SIN are 11-bit signed values.

Pilot estimate
--------------

Products. For every pilot k with received symbol r = (rI, rQ), code signs
sI = (b0 ? -1 : +1) and sQ = (b1 ? -1 : +1), and theta = nco at the pilot's
lane, the reference and the product are::

    C = COS(theta),  S = SIN(theta)
    refI =  sI * C - sQ * S                  (12 bits)
    refQ = -(sI * S + sQ * C)                (12 bits)
    zI = rI * refI - rQ * refQ               (20 bits, exact)
    zQ = rI * refQ + rQ * refI               (20 bits, exact)

Pilot magnitude. Each pilot of each polarization has the magnitude
``M = min(4095, (|zI| + |zQ|) >> 8)``, 12 bits unsigned.

Pair sums. Within a restart segment each pilot k after the first yields one
estimate of each polarization, e_p = z_p(k - 1) + z_p(k), placed at position
n_k - S/2 where n_k is the position of pilot k. The first pilot of a segment
yields no estimate. With polarization averaging on, both polarizations use
E = e_X + e_Y. With it off, each uses E = e_p.

Phase extraction. The CORDIC takes X = EI >>> 6 and Y = EQ >>> 6 (16 bits
signed) and works on 18-bit signed X, Y and a 16-bit accumulator A that wraps
modulo 65536. When X = Y = 0 the phase is 0. Otherwise::

    if X < 0:  X, Y, A = -X, -Y, 32768
    else:      A = 0
    for i in 0 .. 11:
        if Y >= 0:  X, Y, A = X + (Y >>> i), Y - (X >>> i), A + ATAN[i]
        else:       X, Y, A = X - (Y >>> i), Y + (X >>> i), A - ATAN[i]
    psi = ((A + 8) >> 4) mod 4096

with ATAN = 8192, 4836, 2555, 1297, 651, 326, 163, 81, 41, 20, 10, 5. Both
right-hand updates of one iteration use the values from before it.

Unwrap and slope error. Consecutive estimates of one polarization within a
restart segment have the wrapped difference d = WRAP(psi(k) - psi(k - 1)).
The slope error of word m sums the differences d of every estimate of the
word whose predecessor estimate exists, and is valid only when those
differences span exactly SPAN = max(LANES, S) symbols, which happens when the
word holds LANES / S estimates all with predecessors (LANES >= S), or one
estimate with a predecessor (LANES < S). Any other word has slope error 0. An
estimate belongs to the word that holds its pilot k.
With polarization averaging on the error is::

    err(m) = D << (12 - log2(SPAN))

with D the sum of the differences of the joint estimate. With it off it is
(D_X + D_Y) << (11 - log2(SPAN)).

Estimator noise. In pilot-only mode the interpolated phase is the whole
correction, so the noise of the estimates sets the SNR penalty of that mode.
An estimate averages two pilot products per polarization, or four with
polarization averaging. To first order, the phase error of the products at
one pilot position has the variance v = N / (2 P V) in rad^2, where N is the
noise power per symbol, P = 2592 is the pilot power, and V is 2 with
polarization averaging on and 1 with it off. An estimate has the variance
v / 2. The two estimates around a symbol share their middle pilot, so the
interpolated phase (below) at distance t = n - nL from the left estimate has
the variance::

    v * ((1 - x)^2 + 1 + x^2) / 4,    x = t / S

which averages 0.42 v over the payload positions. The table gives the
variances at the SNR where AWGN theory reaches BER 1e-2, with the 1/12 per
component of the 8-bit input rounding included in N, and the SNR penalty
that a Gaussian phase error of the interpolated variance causes at S = 32
with phase noise off. ``make pilot-noise`` computes them. The measured
penalties are in the verification chapter.

.. list-table:: Estimator noise at BER 1e-2, S = 32
   :header-rows: 1

   * - Format
     - SNR
     - Polarization averaging
     - Estimate variance
     - Interpolated variance
     - Penalty
   * - QPSK
     - 7.33 dB
     - on
     - 2.31e-2
     - 1.93e-2
     - 0.536 dB
   * - QPSK
     - 7.33 dB
     - off
     - 4.62e-2
     - 3.86e-2
     - 1.049 dB
   * - 16QAM
     - 13.90 dB
     - on
     - 5.04e-3
     - 4.21e-3
     - 0.468 dB
   * - 16QAM
     - 13.90 dB
     - off
     - 1.01e-2
     - 8.42e-3
     - 0.910 dB
   * - 64QAM
     - 19.74 dB
     - on
     - 1.39e-3
     - 1.16e-3
     - 0.492 dB
   * - 64QAM
     - 19.74 dB
     - off
     - 2.77e-3
     - 2.32e-3
     - 0.933 dB

Frequency loop
--------------

The loop processes every valid word m in order, using the configuration
carried by word m. Its output L is clamped to FMAX = 22369 (200 MHz at
150 GBaud in 2^-24 turns per symbol). The integrator I carries
F = LOOP_FRAC = 15 fraction bits and is clamped to FMAX * 2^F. INIT is
CLAMP(LOOP_INIT, FMAX) of the word's configuration. ::

    if m is a reinitialization word:  I = INIT << F
    if ENABLE:
        I    = CLAMP(I + (err(m) << (F - GAIN_I)), FMAX << F)
        L(m) = CLAMP(RND(I, F) + (err(m) >>> GAIN_P), FMAX)
    else:
        I    = INIT << F
        L(m) = INIT

GAIN_I is at most F, so the integrator step is exact and every non-zero error
moves I.

Word 0 after a datapath reset is a reinitialization word. A reinitialization
decided by the lock state machine after word n makes word n + K_LOCK one,
with K_LOCK = LATENCY + 16 words (48 at LANES = 256). No other word is one,
so a LOOP_INIT committed with ENABLE set takes effect only at the next
reinitialization word or when ENABLE is cleared. The increment of word m
is inc(m) = L(m - K_FO) for m >= K_FO and 0 for m < K_FO, with K_FO = 24, so
every change of the loop, including one made by a commit of ENABLE or
LOOP_INIT, reaches the NCO K_FO words later.

Interpolation and coarse derotation
-----------------------------------

Estimates available to word w are those whose pilot k (the later of the pair)
is visible from w. For symbol n of word w let L be the available estimate with
the largest position not above n and R the available estimate with the
smallest position above n. Within one restart segment available estimates are
S apart, so when both exist their positions are nL and nL + S. ::

    both:        psi = psi_L + RND(t * WRAP(psi_R - psi_L), log2(S)),  t = n - nL
    only L:      psi = psi_L
    only R:      psi = psi_R
    neither:     psi = 0

In blind mode and in unframed words psi = 0. Each polarization uses its own
estimates (the joint ones when polarization averaging is on). The symbol phase
is phi = (nco + psi) mod 4096, and with C = COS(phi), S = SIN(phi) the coarse
symbol is::

    cI = SAT(RND(rI * C + rQ * S, 8), 10)
    cQ = SAT(RND(rQ * C - rI * S, 8), 10)

The coarse symbol carries two fraction bits beyond the input.

Rotation table
--------------

The 32-entry table holds the angles (a - 16) * pi/64 for a = 0 to 31 with
RC[a] = round(512 * cos(angle)) and RS[a] = round(512 * sin(angle)). Index 16
is the zero angle (512, 0). The table serves the final derotation.

The blind phase search rotates with a short table of the same angles,
KC[a] = round(2^KW * cos(angle)) and KS[a] = round(2^KW * sin(angle)), where
round takes halves away from zero. Index 16 is (2^KW, 0).

Blind phase search
------------------

Test phases. With B = 8 or 16 phases, test phase b = 0 to B - 1 uses table
index a(b) = 16 + (b - B/2) * STEP, STEP = 4 (B = 8, blind), 2 (B = 16,
blind), 2 (B = 8, pilot and BPS) or 1 (B = 16, pilot and BPS). Blind mode
spans +/-pi/4, pilot and BPS mode +/-pi/8.

The distance is computed on a reduced scale, on which the payload grid step
is 2^G. The widths below are constants of the package trg_pkg.

.. list-table::
   :header-rows: 1

   * - Name
     - Package constant
     - Value
     - Meaning
   * - G
     - BPS_GRID
     - 4
     - Grid bits of the reduced scale
   * - RW
     - BPS_RED_W
     - 8
     - Width of a reduced component
   * - KW
     - BPS_COEF_SHIFT
     - 6
     - Fraction bits of KC and KS
   * - EMAX
     - BPS_ERR_MAX
     - 15
     - Clamp of the error magnitude

Reduced symbol. Each component x of the coarse symbol (cI or cQ) becomes
r = SAT(RND(x, SR), RW), with SR = 6 - G for 64QAM and SR = 7 - G for 16QAM
and QPSK.

Rotation. For test index a::

    vI = RND(rI * KC[a] + rQ * KS[a], KW)
    vQ = RND(rQ * KC[a] - rI * KS[a], KW)

The rotated components are not saturated.

Slicing. Each of vI and vQ is sliced to the nearest level of the format. The
decision thresholds lie midway between neighbouring levels, a value exactly
on a threshold takes the upper level, and the outermost levels extend to
infinity.

.. list-table::
   :header-rows: 1

   * - Format
     - Levels
     - Thresholds
   * - QPSK
     - +/-(144 >> SR)
     - 0
   * - 16QAM
     - +/-1, +/-3 times 2^(G-1)
     - 0, +/-2^G
   * - 64QAM
     - +/-1, +/-3, +/-5, +/-7 times 2^(G-1)
     - 0, +/-2^G, +/-2^(G+1), +/-3 * 2^G

Distance. With e the component minus its level, each component contributes
t = ``min(|e|, EMAX)^2``, and the distance is D(n, b) = tI + tQ. The
double-precision model slices the coarse symbol itself on the scale of four
times the input grid, rotated by the exact angle, and adds the squared errors
without a clamp.

Averaging. Pilot lanes contribute nothing to any sum. In block mode the sum of
symbol n is over the symbols of its block visible from n's word, the block
being the W positions floor(n / W) * W to floor(n / W) * W + W - 1. Blocks
are counted from the superframe start, so a superframe start ends the block
before it. In sliding
mode it is over the visible symbols of positions n - W/2 to n + W/2 - 1 within
n's restart segment. W is 16, 32 or 64. Joint averaging adds the X and Y sums
for each b and gives both polarizations one decision.

Decision. The chosen phase of symbol n is the b with the smallest sum, the
lower b winning ties, and the fine index of the symbol is a(b). In pilot-only
mode, in unframed words and for symbols whose sums are all empty, the fine
index is 16. A pilot lane takes the fine index of the symbol before it, so
that the pilot is judged against the same reference as the payload around it.
A pilot on the first symbol of a restart segment keeps its own decision. For
each pilot the unit reports the quadrant of the reduced and rotated (vI, vQ)
at the pilot's fine index.

Width selection. The widths were chosen by measuring the quantization loss,
which is the SNR at BER 1e-2 of the bit-true model minus that of the
double-precision model. ``make qloss`` runs both models at LANES = 256 on the
same channel stream with pilot spacing 32, 16 test phases and joint sliding
averaging over 32 symbols. Every SNR point holds 4000 words (over 10^6
symbols per polarization), the points are 0.25 dB apart, and the SNR at BER
1e-2 is interpolated in log10(BER). The chosen set is the first row. The
second row is wide enough to count as an unquantized search, so its loss comes
from the rest of the path. Empty cells were not measured. The last row is
the RSNR cost of the algorithm itself, the SNR at BER 1e-2 of the
double-precision model minus that of AWGN theory.

.. list-table:: Quantization loss in dB (PB is pilot and BPS mode)
   :header-rows: 2

   * - G
     - RW
     - KW
     - EMAX
     - 16QAM PB
     - 16QAM blind
     - 64QAM PB
     - 64QAM blind
     - QPSK PB
     - QPSK blind
     - 16QAM PB
     - 16QAM blind
   * -
     -
     -
     -
     - 100 kHz
     - 100 kHz
     - 100 kHz
     - 100 kHz
     - 100 kHz
     - 100 kHz
     - 1 MHz, 10,000 ps/nm
     - 1 MHz, 10,000 ps/nm
   * - 4
     - 8
     - 6
     - 15
     - 0.045
     - 0.033
     - 0.101
     - 0.099
     - 0.033
     - 0.029
     - 0.043
     - 0.033
   * - 6
     - 12
     - 12
     - 4095
     - 0.023
     - 0.024
     - 0.093
     - 0.084
     - 0.003
     - 0.000
     - 0.019
     - 0.022
   * - 3
     - 6
     - 6
     - 7
     - 0.082
     - 0.050
     - 0.111
     - 0.197
     - 0.051
     - 0.056
     - 0.086
     - 0.054
   * - 3
     - 6
     - 6
     - 15
     - 0.082
     - 0.050
     -
     -
     -
     -
     -
     -
   * - 3
     - 5
     - 6
     - 7
     - 0.078
     - 0.073
     -
     -
     - 0.053
     - 0.035
     -
     -
   * - 3
     - 6
     - 5
     - 7
     - 0.082
     - 0.058
     - 0.131
     - 0.201
     - 0.064
     - 0.071
     -
     -
   * - 3
     - 6
     - 7
     - 7
     - 0.069
     - 0.045
     - 0.110
     - 0.193
     - 0.045
     -
     -
     -
   * - 4
     - 7
     - 6
     - 7
     - 0.060
     - 0.041
     - 0.113
     - 0.169
     - 0.206
     - 0.206
     - 0.075
     - 0.087
   * - 4
     - 7
     - 6
     - 15
     - 0.045
     - 0.033
     - 0.100
     - 0.166
     - 0.033
     - 0.029
     - 0.043
     - 0.033
   * - 4
     - 7
     - 5
     - 15
     - 0.052
     - 0.044
     - 0.119
     - 0.173
     - 0.050
     - 0.062
     - 0.053
     - 0.044
   * - 4
     - 7
     - 7
     - 15
     - 0.035
     - 0.030
     - 0.097
     - 0.162
     - 0.030
     - 0.028
     - 0.033
     - 0.032
   * - Double-precision model against AWGN theory
     -
     -
     -
     - 0.090
     - 0.137
     - 0.166
     - 0.401
     - 0.064
     - 0.096
     - 1.902
     - 1.950

At G = 4 a reduced component of 7 bits clips the corners of a 64QAM
constellation that is still turned by the carrier phase, which costs 64QAM in
blind mode about 0.07 dB against RW = 8. An EMAX of 7 at G = 4 clamps errors
inside the decision regions and costs QPSK about 0.17 dB.

Slip correction
---------------

Slip correction runs in blind mode only. In the other modes, and in unframed
words, the quadrant of every symbol is 0 and no slip is reported. Phases below
are in 4096ths of a turn, and the segment of pilot j is the symbols after
pilot j - 1 up to and including pilot j, or from the first symbol of the
restart segment for its first pilot.

Quarter-turn unwrap. Per polarization, with f(n) = a(n) - 16 the fine angle
in pi/64 steps, the count u starts at 0 on the first symbol of a restart
segment and, for every later symbol, changes by::

    delta = f(n) - f(n - 1)
    u(n)  = u(n - 1) - 1   if delta > 16
    u(n)  = u(n - 1) + 1   if delta < -16
    u(n)  = u(n - 1)       otherwise

The unwrapped step is s(n) = delta + 32 * (u(n) - u(n - 1)), and s = 0 for the
first symbol of a restart segment. The largest step of a segment is its symbol
with the largest ``|s(n)|``, the earliest on a tie.

Pilot phase. Pilot j has the phase A_j of its product z_p(j) (see Pilot
estimate), taken with the phase extraction of the pilot estimate. With
polarization averaging on, both polarizations use the phase of
z_X(j) + z_Y(j).

Usable pilots. Seen from the word of symbol n, a pilot is available when it
lies in the restart segment of n, is visible from that word, lies in one of
the LOOK = 1 + floor(254 / LANES) words after it or earlier, and passes the
floor, which it does when its magnitude M is at least PILOT_FLOOR. The judges
of pilot j are pilots j - 1 and j + 1, or pilots j + 1 and j + 2 when pilot
j - 1 is not available. An available pilot j is left out when both of its
judges are available and its phase lies more than pi/4 from both::

    |WRAP(A_j - A_judge1)| > 512  and  |WRAP(A_j - A_judge2)| > 512

Every other available pilot is usable. A single wrong pilot is left out this
way, the first pilot of a restart segment included, while a carrier step
moves the pilots after it together and leaves them in.

Reference. Symbol n of the segment of pilot j takes a reference R from the
pilots that end the segment. With D = WRAP(A_j - A_(j-1))::

    both usable, |D| <= 768:  R = (A_(j-1) + (D >>> 1)) mod 4096
    both usable, |D| > 768:   R = A_(j-1) before the largest step of the
                              segment, R = A_j from it on
    one usable:               R = phase of that pilot
    neither usable:           R = A_(j-2) when pilot j - 2 is available,
                              else A_(j+1) when pilot j + 1 is available

A pilot is judged at the fine index of the symbol before it, as in the search.
When the segment has no reference the quadrant is that of the unwrap alone,
q(n) = u(n) mod 4.

Quadrant. With r = R >> 5, the reference in pi/64 steps, the quadrant is the
quarter turn that brings the fine angle of the symbol nearest to the
reference, and e is what remains between them, in pi/64 steps::

    x    = (r - (a(n) - 16) + 16) mod 128
    q(n) = x >> 5
    e(n) = (x mod 32) - 16

Angle. A payload symbol of a segment with a reference is far from it when
its residual lies beyond 3pi/32 (|e(n)| > 6). With polarization averaging on
and a reference on both polarizations of the lane, it is far only when
moreover the residuals e_X and e_Y of the lane differ by more than 10 or
add up to more than 10 in magnitude. A far symbol moves seven eighths of the
way from the search to the reference and is derotated with index a'(n) and
quadrant q'(n)::

    m     = (7 * |e(n)|) >> 3, with the sign of e(n)
    t     = (a(n) + 32 * q(n) + m) mod 128
    a'(n) = t mod 32,  q'(n) = t >> 5

Every other symbol is derotated with a(n) and q(n). At low SNR block and
per-polarization averaging can leave the search near pi/4 from the carrier
over several segments, where no quarter turn of it is right. A fixed phase
between the polarizations, which the joint reference does not follow, moves
e_X and e_Y apart by equal amounts and leaves their sum near zero, so up to
a difference of 10 steps (about pi/4) it moves no symbol.

The mean of the two pilots keeps a carrier step of up to 3pi/8 inside the
segment right on both sides of the step. A larger difference is taken as a
step of the carrier and placed at the largest step, as BPS sees it.

A symbol uses pilots j - 2 to j + 2 only. Pilot j + 1 lies at most 2S - 1
symbols after any symbol of the segment, so it is visible at every S and
LANES unless a gap or restart word cuts the look-ahead first. Pilot j + 2
lies at most 3S - 1 symbols after it, within the look-ahead at S = 32 and 64.
A pilot symbol needs no step search, so the lock state machine sees its
quadrant S symbols after it at the latest.

Events. The offset of symbol n is K(n) = (q(n) - u(n)) mod 4, and the offset
in force is 0 at every restart. A pilot whose offset differs from the offset
in force counts one slip for its polarization, sets the slip flag of its word
and becomes the offset in force. Its corrected symbols are the symbols of its
segment that have its offset and whose words see the pilot. Events use q(n),
never q'(n).

Limits. Below LANES = 256 at S = 128, pilot j + 2 lies beyond the look-ahead
of the symbols before the first pilot of a restart segment that lie in an
earlier word than that pilot, so when pilot j + 1 disagrees with it they
follow the first pilot. Two pilots a quarter turn apart cannot tell a wrong
first pilot from a wrong second one, so no rule on pilots j and j + 1 alone
avoids this. The last pilot before a restart word has pilot j - 1 as its
only judge, because context never crosses a restart word, so when it is
wrong the symbols after it up to the restart word follow it, and so do
those of its own segment from the largest step on where it lies more than
3pi/8 from pilot j - 1. A segment none of whose
pilots j - 2 to j + 1 is available keeps the quadrant of the unwrap with
offset 0. Two neighbouring pilots that are both wrong can pass as a carrier
step. The verification chapter gives the counts.

Final derotation
----------------

With index a and quadrant q of the symbol, a'(n) and q'(n) where the angle
rule applies, else the fine index and q(n)::

    yI = cI * RC[a] + cQ * RS[a]
    yQ = cQ * RC[a] - cI * RS[a]
    (yI, yQ) rotated by -q quarter turns:
        q = 0: ( yI,  yQ)   q = 1: ( yQ, -yI)
        q = 2: (-yI, -yQ)   q = 3: (-yQ,  yI)
    oI = SAT(RND(yI', 11), 8),  oQ = SAT(RND(yQ', 11), 8)

At the zero angle and quadrant 0 the output is SAT(RND(c, 2), 8).

Pilot power and lock
--------------------

For every pilot of both polarizations of a word, with output symbol o and
known pilot symbol p, the word adds oI^2 + oQ^2 to its pilot power and
(oI - pI)^2 + (oQ - pQ)^2 to its error power.

Lock windows hold 2^k pilot positions (a position counts once for both
polarizations) with k = max(WIN_LOG2, 3). The window accumulates the pilot
and error power of whole words and closes after the word that brings its
count to 2^k. A restart word discards the open window. A closed window is bad
when (error power << ERR_SHIFT) > pilot power.

The state machine starts unlocked after a datapath reset and counts runs of
bad and good windows, each run ending at a window of the other kind. A window
uses the lock fields carried by the word that closes it.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Event
     - Action
   * - LOSS_RUN or more consecutive bad windows while locked
     - Leave lock, count one lock loss, decide a loop reinitialization,
       restart the bad run.
   * - LOSS_RUN or more consecutive bad windows while unlocked
     - Decide a loop reinitialization, restart the bad run.
   * - LOCK_RUN or more consecutive good windows while unlocked
     - Enter lock, restart the good run.

LOSS_RUN and LOCK_RUN of 0 act as 1. The lock flag of word n is the state
after word n - K_FLAG, K_FLAG = 8, and 0 when n < K_FLAG. Slips and corrected
symbols are counted only when the lock flag of the word holding the pilot is
set.

Constants
---------

.. list-table::
   :header-rows: 1

   * - Name
     - Value
     - Use
   * - Pilot amplitude
     - 36
     - Pilot symbol components
   * - FMAX
     - 22369
     - Clamp of integrator and increment
   * - K_FO
     - 24 words
     - Loop delay
   * - K_LOCK
     - LATENCY + 16 words
     - Reinitialization delay
   * - K_FLAG
     - 8 words
     - Lock flag delay
