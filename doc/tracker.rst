Pilot tracker
=============

The pilot tracker keeps each line's sampling clock locked to the far end. It
runs Goertzel recursions on the kept TEQ output samples of every symbol for up
to two pilot tones per line. At the end of each symbol it turns the two bins
into phases, compares them with a reference averaged over the first symbols
after frequency acquisition, and converts the difference into a timing error
in samples. A loop filter then
sets the line's 16-bit VCXO word, requests slips and stuffs from the framer to
take out whole samples, and hands the FEQ a rotor slope that covers the rest.

Everything below is exact integer arithmetic unless stated otherwise, so a C
model written from this page matches the RTL bit for bit. Products are exact.
We use these helpers throughout:

* ``rs(v, s)`` is ``(v + 2^(s-1)) >> s`` for s > 0 with an arithmetic shift,
  that is, rounding half up. ``rs(v, 0) = v``.
* ``satW(v)`` clamps v to the W-bit two's complement range.
* ``clamp(v, m)`` clamps v to [-m, m].
* ``wrap32(v)`` is v modulo 2^32, read as a signed 32-bit number.

Units used on this page:

.. list-table::
   :header-rows: 1

   * - Quantity
     - Symbol
     - Unit
     - Width
   * - Phase
     - a, ref, r
     - 2^-32 turn
     - 32 bits, wraps
   * - Timing
     - T, e
     - 2^-20 sample
     - 32 bits signed, saturating at +-2^27
   * - Frequency integrator
     - I
     - 2^-16 VCXO LSB
     - 32 bits signed, saturating
   * - VCXO word
     - W
     - 0.01 ppm
     - 16 bits signed

N = 2^L is the line's FFT size from the sample tag (``log2n``), and k is a
pilot's tone index.

Goertzel engine
---------------

Coefficients
~~~~~~~~~~~~

Every pilot needs cos and sin of w = 2 pi k / N. We compute them with a
rotation-mode CORDIC, once per configuration, to 36 fraction bits. The angle
k/N turns is an exact binary fraction, which is why a CORDIC in turns needs no
divide and no search. Pilot k is valid when 1 <= k <= N/2 - 1.

#. j = k x 2^(14-L), the angle in 2^-14 turns (1 <= j <= 8191).
#. If j > 4096, let j' = 8192 - j and neg = 1, else j' = j and neg = 0.
#. x = K, y = 0, z = j' x 2^34 (z in 2^-48 turns, 49 bits signed, x and y 46
   bits signed).
#. For i = 0 to 39, using the old x and y on the right-hand side:
   if z >= 0, then x = x - (y >> i), y = y + (x >> i), z = z - A[i];
   otherwise x = x + (y >> i), y = y - (x >> i), z = z + A[i].
   The shifts are arithmetic (they round toward minus infinity).
#. COS = rs(x, 8), SIN = rs(y, 8). If neg = 1, COS = -COS.

COS and SIN are 38-bit signed values with 36 fraction bits. The recursion
coefficient 2cos(w) is therefore COS / 2^35, that is, 35 fraction bits. Over
every j, \|COS - 2^36 cos w\| and \|SIN - 2^36 sin w\| stay below 0.65, and \|x\|,
\|y\| stay below 2^44 + 2^30.

K = 0x9B74EDA8436 is round(2^44 x prod over i = 0..39 of 1/sqrt(1 + 2^-2i)).
A[i] = round(2^48 x atan(2^-i) / (2 pi)) for i = 0 to 39:

.. code-block:: text

     0: 0x200000000000   1: 0x12E4051D9DF3   2: 0x09FB385B5EE4   3: 0x051111D41DDE
     4: 0x028B0D430E59   5: 0x0145D7E15904   6: 0x00A2F61E5C28   7: 0x00517C5511D4
     8: 0x0028BE5346D1   9: 0x00145F2EBB31  10: 0x000A2F980092  11: 0x000517CC14A8
    12: 0x00028BE60CE0  13: 0x000145F306C1  14: 0x0000A2F9836B  15: 0x0000517CC1B7
    16: 0x000028BE60DC  17: 0x0000145F306E  18: 0x00000A2F9837  19: 0x00000517CC1B
    20: 0x0000028BE60E  21: 0x00000145F307  22: 0x000000A2F983  23: 0x000000517CC2
    24: 0x00000028BE61  25: 0x000000145F30  26: 0x0000000A2F98  27: 0x0000000517CC
    28: 0x000000028BE6  29: 0x0000000145F3  30: 0x00000000A2FA  31: 0x00000000517D
    32: 0x0000000028BE  33: 0x00000000145F  34: 0x000000000A30  35: 0x000000000518
    36: 0x00000000028C  37: 0x000000000146  38: 0x0000000000A3  39: 0x000000000051

The same job also forms the reciprocal R = floor(2^40 / k) by long division,
one quotient bit per cycle. It is used to turn phase into samples.

A job runs for a line after a write to one of its pilot registers and after
the line's frame size in use (``log2n`` of the framer status) changes. It
takes about 170 cycles per line, and jobs of several lines run one after the
other, lowest line first. A pilot is valid when its ``ENABLE`` bit is set,
1 <= k <= N/2 - 1 holds for the job's N, and the line's latest job has
finished with no newer request. COS, SIN and R of a pilot that is not valid
read as 0. For a symbol, a pilot also counts as valid only if the job ran for
the ``log2n`` in the symbol's tags.

A job that is overtaken by a newer request still runs to its end before the
next one starts. Writing ``PILOT0`` and then ``PILOT1`` therefore takes two
jobs, about 330 cycles. A symbol whose first kept sample came before they end
would take no pilot, so the loop is armed when it leaves idle and on every
pilot write, and measures nothing until the jobs are done (see `Measured
symbols`_). Firmware can set TRACK in the cycle after its last pilot write.

Recursion
~~~~~~~~~

For each kept sample x(n) of a symbol, n = 0 .. N-1, and each pilot:

  s(n) = x(n) + rs(COS x s(n-1), 35) - s(n-2),  with s(-1) = s(-2) = 0

x is the 24-bit TEQ output. The state s is 50 bits signed. The CPE takes its
two samples per beat one after the other, so there is no two-step form.

Why 50 bits is enough: the state is the input filtered by
h(m) = sin((m+1) w) / sin w, so \|s(n)\| <= (2^23 + 1/2) x sum over m of \|h(m)\|,
where the 1/2 covers the rounding, which acts like a small extra input. The sum
is largest for the tones next to 0 and N/2 at N = 16,384, where it is about
1/sin^2(pi/N) = 2.72 x 10^7. We evaluated it with the quantized coefficient for
every tone near both ends and a sample of the others, and the worst bound is
2^47.70. So \|s\| < 2^48 for any input and any valid pilot, and the 50-bit state
has two bits to spare. It can never wrap, and the checker asserts it.

Rounding the product each step adds noise that is equivalent to input noise of
at most half an LSB, so its effect on a bin is about 0.3 sqrt(N) LSB rms. The
coefficient error of at most 2^-36 moves the tuned frequency by at most
2^-36 / (2 sin w), which at k = 8,191 and N = 16,384 is 4 x 10^-8 rad per
sample. Over a symbol that is a constant phase bias well under 10^-3 rad,
which the reference removes.

Bins
~~~~

After the last kept sample (n = N-1), with s1 = s(N-1) and s2 = s(N-2):

  Xr = rs(COS x s1, 36) - s2,  Xi = rs(SIN x s1, 36)

X = Xr + j Xi approximates sum over n of x(n) e^(-j w n), the FFT's own sign
convention. Since \|X\| <= N x 2^23 = 2^37 plus rounding, the bins are kept as
40-bit signed values, which never saturate.

Each bin is compared with a double-precision DFT of the same samples and
passes when

  \|X - X_dft\| <= 2^-36 x sum \|x(n)\| x (N + 1/sin w) / sin w + 2N

The first term needs the factor N because the quantized coefficient detunes
the resonator by up to 2^-36 / sin w per sample, which over a symbol becomes a
phase ramp that grows with N. The second term covers the rounding. Over every
tone within 600 of either end of the band at N = 16,384 and a sample of the
others, with a full-scale tone and with the input that maximizes the state,
the worst error is 0.19 of this bound.

Phase measurement
-----------------

The phase of a bin comes from a vectoring-mode CORDIC in 2^-32 turns.

#. If Xr < 0: x = -Xr, y = -Xi, z = 2^31. Otherwise x = Xr, y = Xi, z = 0.
#. x = x x 2^8, y = y x 2^8 (eight guard bits). Since \|X\| <= 2^37 plus
   rounding and the CORDIC gain is 1.65, \|x\| and \|y\| stay below 2^46, and
   48-bit signed registers never overflow.
#. For i = 0 to 31, with old x and y on the right: if y >= 0, then
   x = x + (y >> i), y = y - (x >> i), z = z + B[i]; otherwise
   x = x - (y >> i), y = y + (x >> i), z = z - B[i].
#. a = z modulo 2^32.

B[i] = rs(A[i], 16), the same table as the coefficients. A bin of zero gives
a = 0.

The timing error of pilot p with index k, reciprocal R and phase a, measured
against a predicted timing T_pred, is:

  r = wrap32(a - ref - P(T_pred, k)),   e = clamp(rs(r x R, 52 - L), 2^27)

where P(T, k) = rs(T x k x 2^12, L) modulo 2^32 is the phase in turns that a
window delay of T samples gives tone k. A window that starts T samples late
sees X multiplied by e^(j 2 pi k T / N), so a positive e means the window is
later than predicted. Because r wraps, e is unambiguous only while the true
error stays within N / (2k) samples of the prediction.

Loop
----

States and gears
~~~~~~~~~~~~~~~~

Each line has its own loop. It is idle while ``track`` or ``enable`` of the
line's configuration is clear. When both are set, the loop waits for its start
symbol, which is the first measured symbol (below), and then runs through four
gears: frequency acquisition, capture, the wide PI gear and the narrow PI gear.

.. list-table::
   :header-rows: 1

   * - Gear
     - ``STATUS.GEAR``
     - Error from
     - VCXO update
     - Length
   * - Idle
     - 0
     - none
     - none
     - while ``track`` or ``enable`` is clear
   * - Waiting for the start symbol
     - 1
     - both pilots
     - W from the integrator
     - one measured symbol
   * - Acquisition
     - 2
     - pilot 0
     - integrator += KA x e
     - ``ACQ_LEN`` symbols
   * - Capture
     - 3
     - none, T follows the moves only
     - W from the integrator
     - 2^``CAPTURE`` symbols
   * - Wide
     - 4
     - mix
     - PI with ``KP_WIDE``, ``KI_WIDE``
     - ``WIDE_LEN`` symbols
   * - Narrow
     - 5
     - mix
     - PI with ``KP_NARROW``, ``KI_NARROW``
     - until the loop restarts or loses lock

After the start symbol the loop enters acquisition if pilot 0 takes part and
``ACQ_LEN`` is not 0, and capture otherwise. Acquisition is followed by
capture, or by the wide gear (the narrow gear if ``WIDE_LEN`` is 0) if the
reference has already been averaged since the loop started (after a loss of
lock). Capture is followed by the wide gear,
or by the narrow gear if ``WIDE_LEN`` is 0.

The acquisition gear exists because of the drift at 100 ppm. At N = 16,384
with CE = 1,280 the window moves 1.77 samples per symbol, more than the slips
can follow, and a pilot's phase moves by k/N x 1.77 turns per symbol. That is
unambiguous only below the alias bound k < N / (2 x 10^-4 x (N + CE)), which
is 4,638 here. Pilot 0 must sit below this bound (we suggest about N/8), and
the acquisition gear uses it alone to measure the drift and pull the VCXO.
Pilot 1 is the tracking pilot and should sit mid-band or higher, where the
timing noise is lowest.

The capture gear is there because of the reference noise. A reference taken
from one symbol carries that symbol's noise, 0.014 sample rms for a pilot at
N/4 and 30 dB, and the loop would hold the window that far from where it
really was for good. Averaging over 32 symbols (the reset value of
``CAPTURE``) brings this down to 0.0025. An average needs a window that stands
still, so capture comes after acquisition has taken out most of the clock
offset. During capture the VCXO word is held,
no slip or stuff is requested, and T only follows the moves that apply. The
first capture symbol takes a fresh reference, and the later ones add their
residuals against it. This keeps the residuals far inside half a turn even
when the window has wandered several samples during acquisition, which
happens at CE = 0, where every stuff is refused. The
averaged reference therefore describes the mean position of the window over
the capture symbols, less the moves applied since the first of them, and this
is the position that the loop holds from then on.

Measured symbols
~~~~~~~~~~~~~~~~

A symbol is measured when all of these hold:

* the tracker saw its first and its last kept sample while the loop was not
  idle and not armed,
* one generation and one ``log2n`` hold throughout the symbol,
* its tags do not show ``ev_frame``,
* none of its kept samples was dropped at the Goertzel queue (see
  `Throughput`_),
* at least one pilot takes part.

A pilot takes part when it is valid at the symbol's first kept sample (see
`Coefficients`_) and, on every symbol but the start symbol, it also took part
in the start symbol. Only pilots that take part get a reference.

The loop is armed when it leaves idle and when a pilot register is written
while it runs. An armed loop counts the period starts of the line, and it is
disarmed at the second one, so the first symbol it can measure is the one
that begins there. In the RTL the line must also have no coefficient job
pending or running at that symbol's first kept sample, else the symbol is not
measured and the next one is tried. Two jobs of one line take about 340
cycles and four lines at most 1,400, while the shortest symbol lasts 2,816
cycles in the CPE and 5,632 in the line card, so at the contracted sample
rate the jobs have always ended and the rule depends on the tags alone. A
record that reaches the sequencer while the line is armed belongs to a symbol
that ended before the start or the write, and it is dropped. For example,
TRACK set 20 samples before the period start of symbol 10 makes symbol 11 the
start symbol, with symbol 10 taking no part whatever the jobs are doing.

The loop restarts, and waits for a new start symbol, in these cases:

* a tag of the line shows a generation or a ``log2n`` other than the loop's,
  while the loop is in acquisition, capture, wide or narrow,
* a period start of the line shows ``ev_frame``,
* a pilot register of the line is written.

The start symbol is the first measured symbol whose first kept sample comes
at or after the restart. A restart keeps I and clears ``LOCKED`` without a
``trk_ctl_lock_lost`` pulse. A start from idle sets I = ``VCXO_START`` x 2^16
and ``SYMBOLS`` = 0. Pending slip and stuff requests are forgotten at every
restart and while the loop is idle. A symbol that shows ``ev_frame`` is never
measured because its coefficient job may still be running at its first kept
sample. Its frame change restarts the loop, so the next symbol is the start
symbol.

A symbol is updated at its last kept sample, so a restart from the tags
always comes after the update of the symbol that ended before it. For example,
when ``ev_frame`` shows at the period start of symbol 50, symbol 49 is still
updated in its own gear, the loop then waits (``GEAR`` = 1), symbol 50 is not
measured, and symbol 51 is the start symbol. A generation or ``log2n`` change
is ordered in the same way. A pilot write and a change of ``track`` or
``enable`` are not. They take effect when they are made, and an update still
in work is dropped, as is every record that the sequencer takes while the
loop is armed. A symbol that ended shortly before a pilot write (within four
updates of about 250 cycles) therefore gets no update, which a model without
cycle time cannot predict, so the pilot registers are best written with
``TRACK`` clear or with the line quiet. The gains, gear lengths, ``MIX``,
``CAPTURE`` and the lock rules are
read once per update, when the sequencer takes the symbol's record, so a write
to them applies from the next update on.

Per-symbol update
~~~~~~~~~~~~~~~~~

At the end of a measured symbol the loop runs these steps in order. m is the
symbol's own move, +1 if its tags show ``ev_slip``, -1 if they show
``ev_stuff`` without ``ev_stuff_refused``, and 0 otherwise. The gear is the
one the symbol was measured in, until step 9 changes it. "Pending" means a
slip or stuff request pending at the symbol's last kept sample.

#. Phases a_p of the pilots that take part.
#. T_pred = 0 on the start symbol, otherwise T_pred = sat32(T + m x 2^20).
#. Reference: on the start symbol, on the first capture symbol (capture count
   0), and on a symbol whose tags show ``ev_bank`` or ``ev_offset``,
   ref_p = a_p - P(T_pred, k_p) modulo 2^32 for every pilot that takes part.
   A bank switch or an offset moves the window by an amount the tracker does
   not know, so we take the new reference such that this symbol measures
   exactly T_pred. In the capture gear such a symbol also clears the capture
   sums and count, so the average starts again with it.
#. Residuals r_p = wrap32(a_p - ref_p - P(T_pred, k_p)) and errors
   e_p = clamp(rs(r_p x R_p, 52 - L), 2^27).
#. Combined error. On the start symbol, in acquisition and in capture,
   e = e_0 if pilot 0 takes part and e_1 otherwise. In the PI gears,
   e = rs(MIX x e_0 + (256 - MIX) x e_1, 8) when both pilots take part, and
   otherwise the one that does. The RTL forms the mix as
   e_1 + rs(MIX x (e_0 - e_1), 8), which is the same number.
#. Timing: T = clamp(T_pred, 2^27) in capture and T = clamp(T_pred + e, 2^27)
   otherwise. On the start symbol this gives T = 0.
#. Integrator and word, with c = clamp(T + q, 2^19) where q is +2^20 when a
   slip is pending, -2^20 when a stuff is pending, and 0 otherwise:

   * start symbol and capture: I unchanged,
   * acquisition: I = sat32(I + rs(e x KA, 11)),
   * wide or narrow: I = sat32(I + rs(c x KI, 16)),

   then W = sat16(rs(I, 16)) in the PI gears plus rs(c x KP, 28) inside the
   saturation, and W = sat16(rs(I, 16)) otherwise. The word goes out with a
   one-cycle ``trk_ctl_vcxo_update`` strobe on every measured symbol.
#. ``SYMBOLS`` counts the symbol, saturating at 65,535.
#. Gear count:

   * start symbol: T = 0, all counts and both capture sums are cleared, the
     reference counts as not averaged, the loop takes the symbol's generation
     and ``log2n``, and it enters acquisition or capture as described above.
     The start symbol counts toward no gear.
   * acquisition: the count goes up by one. When it reaches ``ACQ_LEN`` it is
     cleared and the loop enters capture with T = 0, or the wide gear (the
     narrow gear if ``WIDE_LEN`` is 0) if the reference has already been
     averaged.
   * capture: S_p = S_p + r_p for every pilot that takes part, where S_p is a
     37-bit sum and r_p is taken as a signed number, and the count goes up by
     one. The 37 bits hold 32 residuals of magnitude up to 2^31, so S_p never
     wraps. When the count reaches 2^``CAPTURE``, every pilot that takes part
     gets ref_p = ref_p + rs(S_p, ``CAPTURE``) modulo 2^32, the sums and the
     count are cleared, the reference counts as averaged, and the loop enters
     the wide gear (the narrow gear if ``WIDE_LEN`` is 0).
   * wide: the count goes up by one. When it reaches ``WIDE_LEN`` it is
     cleared and the loop enters the narrow gear.

#. Lock, only in the narrow gear. An unlocked loop counts consecutive symbols
   with \|T\| <= ``LOCK_THRESH`` and declares lock (``trk_ctl_lock`` pulse)
   when the count reaches ``LOCK_COUNT``. A locked loop counts consecutive
   symbols with \|T\| > ``LOSS_THRESH``. When that count reaches
   ``LOSS_COUNT``, the loop drops lock (``trk_ctl_lock_lost`` pulse) and
   clears the count. It goes back to acquisition if pilot 0 took part in the
   start symbol and ``ACQ_LEN`` is not 0, else to the wide gear if
   ``WIDE_LEN`` is not 0, and otherwise it stays in the narrow gear. The
   reference and T are kept, and acquisition is then followed by the wide
   gear (the narrow gear if ``WIDE_LEN`` is 0). This step sees the gear that step 9 left, so the symbol on which the
   loop enters the narrow gear already counts. With the reset values and T
   inside ``LOCK_THRESH`` from then on, the pulse comes with the update that
   makes ``SYMBOLS`` = 88 (1 start, 16 acquisition, 32 capture and 32 wide
   symbols, then 7 more).
#. Slip or stuff, not on the start symbol, not when the loop is in capture
   after step 9, not when it is in acquisition after step 9 with the gear
   count at ``ACQ_LEN`` - 1 and the reference not yet averaged, and only with
   no request pending. If T <= 2^19 + 2^16 the
   stuff hold is cleared. Then a stuff is requested if T > 2^19 + 2^16 and
   the stuff hold is clear, and a slip if T < -(2^19 + 2^16).

``PHASE0``, ``PHASE1``, ``ERROR0``, ``ERROR1`` and the bins take the values of
the symbol. A pilot that takes no part shows phase, error and bins of 0.

The clamp in step 7 keeps the PI gears from fighting the slips. Beyond half a
sample the whole samples are the slips' job, and a pending request already
counts as done. The extra 1/16 sample in step 11 stops a request ping-pong
around exactly half a sample. A request made on the second to last
acquisition symbol would apply at the first capture symbol, whose reference
is taken with that move in T_pred. The loop would then hold the window a
whole sample away from where capture found it, and at CE = 0, where the stuff
back is refused, the VCXO alone would have to move it after capture. So that
update makes no request, and a request from the symbol before it applies
during acquisition.

Slip and stuff requests
~~~~~~~~~~~~~~~~~~~~~~~

A request is a one-cycle pulse on ``trk_ctl_slip`` or ``trk_ctl_stuff``, and
the pending flag rises with it. A request leaves after the symbol's last kept
sample, when the next period has already begun, so the request that the
update of symbol q makes should apply at the period start of symbol q + 2. The
flag is cleared by the first of these:

* the period start of symbol q + 2, if its tag shows ``ev_slip``,
  ``ev_stuff`` or ``ev_stuff_refused``,
* the period start of symbol q + 3, whatever its tag shows,
* a restart of the loop, or the loop going idle.

Sequence numbers are compared modulo 2^16, and period starts of other symbols
leave the flag alone. Any of the three events clears it at q + 2, because
control may have passed on a firmware request in place of ours.

When the period start of q + 2 shows ``ev_stuff_refused`` while our stuff is
pending, we set the line's stuff hold. A held line asks for no stuff, and the
hold is cleared by the first update that may request (step 11) and finds T
back within 2^19 + 2^16, or by a restart or the loop going idle. Slips are not
held. A refusal means the framer has no extension samples left to take, and
the next stuff would be refused too. Asking again every other symbol would
swing the VCXO word, because step 7 counts a pending request as done. With
CE = 0 and no offset every stuff is refused, so the VCXO alone brings T back.

Control drops a request that meets a pending slip or stuff, the correlator's
hold or a soft reset of the line. Such a request shows nothing at q + 2, and
we give up on it one period later so that the loop can ask again. For
example, a slip requested by the update of symbol 40 during a correlation job
is still pending at the update of symbol 42, is forgotten at the period start
of symbol 43, and the update of symbol 43 may request it again if T is still
beyond the limit.

The tracker makes at most one request every two symbols. This is the case of
the design review where a slip landed a symbol late and was asked for twice,
and the pending flag is what keeps the second request away. The decision in
step 11 uses the pending state at the symbol's last kept sample, so the
outcome does not depend on how fast the sequencer runs.

Rotor slope
~~~~~~~~~~~

The FEQ rotor turns tone k by -2 pi k slope / 2^32, so a window that is T
samples late needs slope = T x 2^32 / N. The tracker drives

  slope = sat32(rs((T + m_next x 2^20) x 2^12, L))

where m_next is the move of the most recent period start of the line whose
sequence number is later than that of the symbol that last updated T, and 0
if there is none. So the slope that control writes into a symbol's record
already includes the slip or stuff of that symbol. The slope is 0 while the
loop is idle or waiting for its start symbol, and it follows T with two
cycles of delay. Since \|T\| <= 2^27, \|slope\| <= 2^30 at every N.

Gains and expected figures
--------------------------

Let a = 10^-8 x (N + CE) be the drift in samples per symbol that one VCXO LSB
causes. With loop gains g per symbol, the register values are:

.. list-table::
   :header-rows: 1

   * - Register
     - Formula
     - Reset (N = 16,384, CE = 1,280)
   * - ``KA``
     - 2^7 x g_a / a, g_a = 1/4
     - 181,159
   * - ``KP_WIDE``
     - 2^8 x g_p / a, g_p = 1/4
     - 362,319
   * - ``KI_WIDE``
     - 2^12 x g_i / a, g_i = 1/64
     - 362,319
   * - ``KP_NARROW``
     - 2^8 x g_p / a, g_p = 1/8
     - 181,159
   * - ``KI_NARROW``
     - 2^12 x g_i / a, g_i = 1/256
     - 90,580
   * - ``MIX``
     - 256 x k_0^2 / (k_0^2 + k_1^2)
     - 51 (pilots at N/8 and N/4)

Both PI gears are critically damped (g_i = g_p^2 / 4), with a double pole at
0.875 and 0.9375 per symbol. At N = 512 and CE = 0 the largest value is
12.5 x 10^6, which still fits the 24-bit fields. Firmware must recompute the
gains whenever N or CE changes.

Acquisition is critically damped too. The word of an update reaches the VCXO
after the symbol, so the drift that symbol q + 1 measures still carries the
frequency error of symbol q, and the gear behaves as
f(q+1) = f(q) - g_a x f(q-1). With g_a = 1/4 both poles sit at 0.5, and after
16 symbols a 100 ppm offset is down to a few VCXO LSBs, and what is left is
the noise of pilot 0's measurements. We tried mixing pilot 1 into the second
half of acquisition, which halves that noise in the model. At the top level
it failed: at the full offset the data tones next to pilot 1 leak into its
bin (it sits 0.4 bin off at N/4 and N = 16,384), so pilot 1's reference from
the start symbol can be a wrap away, and mixing it in pulled the VCXO word
by 2,000 LSBs in one run.

An earlier revision used g_a = 1/2 with 8 symbols on pilot 0 alone. Its poles
sit at 0.71 with an angle of 45 degrees, so several ppm could be left when
capture began (193 LSBs, 0.034 sample per symbol, in one run). The window
then drifted by more than a sample during capture, and the PI gears were
still taking that transient out after lock. That, and the slips that landed
on the first capture symbol, made the tail of the phase error figures (see
`Lock target`_).

At 30 dB pilot SNR the bin phase has 0.0036 turn rms of noise, so a pilot at
k = N/4 measures T with 0.014 sample rms, and pilot 0 at N/8 with 0.028. The
timing noise of a pilot goes as 1/k, so the mix with the least noise weights
each pilot by k^2, and ``MIX`` = 51 gives pilots at N/8 and N/4 a combined
0.0125 sample rms. The narrow gear passes g_p / (2 - g_p) = 0.067 of the
measurement variance, so the window should jitter by about 0.0033 sample rms.
The references averaged over 32 capture symbols add a fixed offset of about
0.0022 sample rms through the same mix, so we expect about 0.004 sample in
all. A run misses 0.01 only if that offset passes about four of its standard
deviations.

Lock target
~~~~~~~~~~~

The lock target is measured against the true position of the window. For each
symbol, the true delay is the far-end time of the window's middle sample less
the ideal far-end time of that symbol's middle, in samples. The loop holds the
mean true delay of the capture symbols, each taken less the moves applied from
the first capture symbol's period start up to that symbol. The error of a
symbol is its true delay less this held delay, and the target asks for an rms
error under 0.01 sample over the symbols after the ``trk_ctl_lock`` pulse, and
for the pulse within 100 symbols of the start symbol. Measuring about the mean
after lock instead would hide the reference offset, which the FEQ can absorb
but the lock target counts.

``make lock`` measures the target on the tracker's bit-exact model, which the
unit testbench shows equal to the RTL. It closes the loop through a VCXO of
0.01 ppm per LSB at N = 16,384 with pilots at k = 2,048 and 4,096, 30 dB pilot
SNR, the reset values of the registers and the gains of the table above for
the CE in use. Every run lasts 200 symbols, and noise seeds 1 to 256 run at
each CE and sign of the offset. The figures of this revision and of the
previous one (g_a = 1/2, 8 acquisition symbols on pilot 0 alone, ``MIX`` = 0)
are in the pilot tracker verification document, section "Lock figures". Every
run now locks at symbol 88, and 2 of the 1,024 runs end above 0.01 sample
(worst 0.0201), where the previous revision missed a target in 32 (worst
0.37).

Before, the misses came from the acquisition transient described in `Gains
and expected figures`_, and at CE = 0 from slips that landed on the first
capture symbol (the 0.37 sample run lost lock after it). What remains of the
tail is the noise of pilot 0 in the last acquisition symbols, which can still
leave a drift of a few hundredths of a sample per symbol in capture (0.0201
in one run), and the offset of the references averaged over the 32 capture
symbols, which the error definition counts (0.0093 of the 0.0103 sample in
the other run). A 64-symbol capture, with the wide gear cut to 8 symbols to stay
inside 100 symbols, was tried on the worst seeds and made them worse (up to
0.024 sample), because the window drifts for longer during capture and the
PI gears are still settling at lock.

Registers
---------

The tracker window sits at line offset 0x00600, 64 words, register r at word
r. Writes take the whole word, bits outside the fields are ignored and read
as 0. A write to a read-only or unlisted word, or a value out of range, is
answered with an error and changes nothing. A read of an unlisted word is
answered with an error and returns 0. A write to a pilot register restarts
the loop and arms it.

.. list-table::
   :header-rows: 1

   * - Word
     - Name
     - Access
     - Reset
     - Fields
   * - 0
     - ``PILOT0``
     - RW
     - 0
     - [12:0] INDEX, [16] ENABLE
   * - 1
     - ``PILOT1``
     - RW
     - 0
     - [12:0] INDEX, [16] ENABLE
   * - 2
     - ``GEAR``
     - RW
     - 0x2010
     - [7:0] ACQ_LEN, [15:8] WIDE_LEN (symbols)
   * - 3
     - ``MIX``
     - RW
     - 51
     - [8:0] weight of pilot 0 in 1/256, at most 256
   * - 4
     - ``KA``
     - RW
     - 181,159
     - [23:0]
   * - 5
     - ``KP_WIDE``
     - RW
     - 362,319
     - [23:0]
   * - 6
     - ``KI_WIDE``
     - RW
     - 362,319
     - [23:0]
   * - 7
     - ``KP_NARROW``
     - RW
     - 181,159
     - [23:0]
   * - 8
     - ``KI_NARROW``
     - RW
     - 90,580
     - [23:0]
   * - 9
     - ``LOCK``
     - RW
     - 0x0408
     - [7:0] LOCK_COUNT, [15:8] LOSS_COUNT, each at least 1
   * - 10
     - ``LOCK_THRESH``
     - RW
     - 2^16
     - [26:0] in 2^-20 sample
   * - 11
     - ``LOSS_THRESH``
     - RW
     - 2^19
     - [26:0] in 2^-20 sample
   * - 12
     - ``VCXO_START``
     - RW
     - 0
     - [15:0] word loaded at a start from idle
   * - 13
     - ``CAPTURE``
     - RW
     - 5
     - [2:0] log2 of the capture symbols, at most 5
   * - 16
     - ``STATUS``
     - RO
     - 0
     - [2:0] GEAR (0 idle, 1 armed or waiting for the start symbol, 2 acquisition,
       3 capture, 4 wide, 5 narrow), [3] LOCKED, [4] SLIP_PENDING,
       [5] STUFF_PENDING, [6] PILOT0_VALID, [7] PILOT1_VALID
   * - 17
     - ``TIMING``
     - RO
     - 0
     - T
   * - 18
     - ``FREQ``
     - RO
     - 0
     - I
   * - 19
     - ``WORD``
     - RO
     - 0
     - [15:0] W
   * - 20
     - ``SLOPE``
     - RO
     - 0
     - slope now driven
   * - 21, 22
     - ``PHASE0``, ``PHASE1``
     - RO
     - 0
     - a_p of the last measured symbol
   * - 23, 24
     - ``ERROR0``, ``ERROR1``
     - RO
     - 0
     - e_p of the last measured symbol, sign-extended
   * - 25
     - ``SYMBOLS``
     - RO
     - 0
     - [15:0] measured symbols since the loop left idle, saturating
   * - 27
     - ``DROPS``
     - RO
     - 0
     - [15:0] kept samples dropped at the Goertzel queue, saturating,
       cleared only by reset
   * - 32 to 39
     - ``COS0``, ``SIN0``, ``COS1``, ``SIN1``
     - RO
     - 0
     - 38-bit values, low word first, high word sign-extended
   * - 40 to 43
     - ``RECIP0``, ``RECIP1``
     - RO
     - 0
     - R, low word first
   * - 44 to 51
     - ``BIN0_RE``, ``BIN0_IM``, ``BIN1_RE``, ``BIN1_IM``
     - RO
     - 0
     - 40-bit bins of the last measured symbol, low word first, 0 for a
       pilot that took no part

Ports
-----

``gmb_trk`` has the parameters ``NUM_LINES``, ``LOG2N_MAX`` and
``SAMPLES_PER_BEAT`` of the core, and runs on ``clk`` with ``rst_n``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Type
     - Meaning
   * - ``teq_buf_valid``, ``teq_buf_beat``
     - in
     - 1, ``gmb_teq_beat_t``
     - TEQ output beats with their tags
   * - ``ctl_line_cfg``
     - in
     - ``gmb_line_cfg_t`` per line
     - ``track`` and ``enable`` start and stop the loop
   * - ``tim_ctl_status``
     - in
     - ``gmb_frm_status_t`` per line
     - frame size in use, for the coefficient jobs
   * - ``ctl_trk_tbl_valid``, ``ctl_tbl_req``
     - in
     - 1, ``gmb_tbl_req_t``
     - register access, entry = word
   * - ``trk_ctl_tbl_ack``, ``trk_ctl_tbl_rsp``
     - out
     - 1, ``gmb_tbl_rsp_t``
     - acknowledge the cycle after the request, data in [31:0]
   * - ``trk_ctl_slip``, ``trk_ctl_stuff``
     - out
     - per line
     - request pulses
   * - ``trk_ctl_slope``
     - out
     - 32 bits per line
     - rotor slope
   * - ``trk_ctl_vcxo_word``, ``trk_ctl_vcxo_update``
     - out
     - 16 bits and 1 per line
     - VCXO word and its strobe
   * - ``trk_ctl_lock``, ``trk_ctl_lock_lost``
     - out
     - per line
     - event pulses

Throughput
----------

The Goertzel engine keeps one pipeline for all lines and both pilots. An
operation reads the pilot's two states and multiplies the 50-bit state by the
38-bit coefficient as nine partial products of at most 18 x 14 bits in one
stage. The next stage adds the products, the rounding constant, x(n) and the
inverted s(n-2) (for a bin, 0 and the inverted s2) shifted up by 35 or 36 bits
in carry-save form, and resolves the low 46 bits to a carry. The +1 that
completes -s(n-2) is folded into the rounding constant. The input terms can
join the product sum because they are integers above the rounding point, so
the result is the same number as in the formulas above.

The last stage adds the 44-bit high part as two pieces side by side, 20 bits
with the carry from below and 24 bits without it, and writes them to a result
register four cycles after the read. The register keeps the lower piece's
carry apart, and that carry is added on the way out. In the next cycle the
state tables take the result, or a bin leaves for the tracker's bins queue. An
operation that reads the same pilot in that cycle takes its s1 from the result
register and its s2 from the old s1, so the loop through a state is still four
cycles. We split the high add because one carry chain over all 44 bits,
followed by the load of every state table, missed the clock in the synthesis
estimate of the line card.

Samples queue in an eight-entry FIFO, and each kept sample issues one
operation per pilot in consecutive cycles. A second sample of the same line
waits until the first has been written back. The CPE's two-sample beat thus
takes exactly 8 cycles, and the line card's four lines take 8 of every 11.
The two bins of each pilot are four more operations at the end of a symbol,
which the queue absorbs.

At the contracted sample rate the queue never fills. When the AFE runs above
its contract, the TEQ can deliver a beat every 8 cycles in the CPE and every
2 cycles in the line card. The CPE then leaves no time for the bins, and in
the line card the recursion can't follow one line at that rate. A beat that finds
the queue full is dropped whole and its kept samples are counted in
``DROPS``. Its symbol is not measured, so no update comes from it, and a
symbol whose last kept sample was dropped sends neither a record nor bins.
The next beat of the line that enters the queue starts both pilot states from
zero, because the bound on the state holds only over the samples of one
symbol. The core shows the tracker kept samples only of lines with
``ENABLE`` and ``TRACK`` set, so a burst on a line that does not track can't
take queue entries from one that does.

The per-symbol steps run on a shared sequencer with one 17 x 17 multiplier,
used column by column for the wide products, and one phase CORDIC at two
cycles per step. A symbol takes about 250 cycles. The shortest symbol in the
line card lasts 5,632 cycles, so four lines ending together still finish long
before their next symbols end. Records and bins of finished symbols wait in
two queues that pair up in order. Restarts from the tags travel as records
without bins in the same record queue, which is how they keep their place
behind the symbol before them. The record queue has eight entries, so that each
of four lines can have a symbol and a restart waiting, and the bins queue has
four.

A few adds are arranged for the clock, and none of them changes a result. The
rounding constant of a wide product joins the partial product of its column,
so that the multiplier's accumulator adds two terms. Both CORDICs keep the
carry out of the low half of each word apart, and it enters the upper half in
the next add, so the two halves of an add run side by side. The shift cycle
adds the kept carry before it shifts, because one carry chain over 46 to 49
bits missed the clock. The capture average first shifts S
right by c - 1 bits and then adds 1 and shifts by one more bit, which gives
rs(S, c) without a full add after the decode of c.

Modules
-------

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``gmb_trk``
     - top of the tracker, record and bins queues
   * - ``gmb_trk_regs``
     - register window of every line
   * - ``gmb_trk_coef``
     - coefficient jobs (rotation CORDIC and reciprocal)
   * - ``gmb_trk_goertzel``
     - sample queue, recursion pipeline and bins
   * - ``gmb_trk_watch``
     - measured symbols, arming, restarts and period starts from the tags
   * - ``gmb_trk_loop``
     - line states, restarts and the working copy of the per-symbol update
   * - ``gmb_trk_step``
     - step sequencer of the update
   * - ``gmb_trk_gear``
     - symbol count, gear and lock steps (steps 8 to 10)
   * - ``gmb_trk_request``
     - slip and stuff requests, pending flags and the stuff hold
   * - ``gmb_trk_slope``
     - rotor slope
   * - ``gmb_trk_phase``
     - phase CORDIC
   * - ``gmb_trk_mul``
     - shared multiplier

Changes in this revision
------------------------

This revision follows the RTL. The C model must take up these changes to the
previous text:

* The loop runs start symbol, acquisition, capture, wide, narrow. The old
  single capture symbol is now the start symbol, and the new capture gear
  averages the reference over 2^``CAPTURE`` symbols after acquisition. Its
  first symbol takes a fresh reference, T follows only the moves, I is held,
  and no request is made (`Per-symbol update`_, steps 3, 6, 7, 9 and 11).
* ``STATUS.GEAR`` is three bits with the codes of the gear table, and
  ``CAPTURE_WAIT`` is replaced by code 1.
* ``CAPTURE`` is a new register at word 13. ``GEAR`` resets with
  ``WIDE_LEN`` = 32 and ``LOCK_THRESH`` to 2^16.
* A symbol whose tags show ``ev_frame`` is not measured and restarts the loop.
  ``ev_frame`` no longer re-takes the reference.
* A pilot takes part only if it took part in the start symbol, and it is valid
  for a symbol only if its job ran for the symbol's ``log2n``.
* The request decision and q use the pending state at the symbol's last kept
  sample.
* A loss of lock keeps the averaged reference, so acquisition is then followed
  by the wide gear. A restart clears ``LOCKED`` without a pulse.
* The slope follows T two cycles later.
* A read of an unlisted word answers with an error. ``ERROR0`` and ``ERROR1``
  are sign-extended from 29 bits.
* A coefficient job takes about 170 cycles, and a pilot that is not valid
  reads COS, SIN and R as 0.
* The phase CORDIC keeps x and y in 48 bits, and the Goertzel pipeline folds
  the input term into the product sum. Neither changes a result.
* The capture sums S_p are 37 bits wide, not 36, because 32 residuals of up
  to 2^31 need 37 bits.
* ``CAPTURE`` resets to 5, so the reference is averaged over 32 symbols, and
  lock comes at ``SYMBOLS`` = 88 with the reset values.
* A refused stuff sets the line's stuff hold, which blocks further stuff
  requests until T is back within the request limit (`Slip and stuff
  requests`_, step 11).
* A request made by the update of symbol q is forgotten at the period start
  of symbol q + 3 whatever its tag shows, and only the period start of
  symbol q + 2 can clear it through ``ev_slip``, ``ev_stuff`` or
  ``ev_stuff_refused``. Before, a request that control dropped stayed pending
  until a restart.
* A beat that finds the Goertzel queue full is dropped and its kept samples
  are counted in the new ``DROPS`` register (word 27). Its symbol is not
  measured, and the next beat of the line starts the pilot states from zero.
* A restart from the tags follows the update of the symbol that ended before
  it, and a pilot write or a change of ``track`` or ``enable`` takes effect at
  once. The lock step counts the symbol on which the loop enters the narrow
  gear. The previous text implied both and now states them.
* A start from idle and a pilot write arm the loop, which then measures no
  symbol before the second period start of the line and drops the records it
  takes meanwhile. Before, the symbol that began during the coefficient jobs
  took no pilot in the RTL but both in the model, so firmware had to wait for
  the jobs before it set TRACK.
* The bins of a pilot that takes no part read 0, like its phase and error.
  Before, the RTL kept the Goertzel engine's bins of such a pilot.
* ``KA`` follows g_a = 1/4 and resets to 181,159, and ``GEAR`` resets to
  0x2010 (``ACQ_LEN`` = 16), so that acquisition is critically damped
  (`Gains and expected figures`_). The update of the second to last
  acquisition symbol requests no slip or stuff (step 11).
* ``MIX`` resets to 51 in place of 0, the noise weight of pilot 0 at N/8
  against pilot 1 at N/4.
