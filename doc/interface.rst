Pukekohe-DFE interface specification
====================================

Pukekohe-DFE equalizes a full-duplex 31.25 Mb/s PAM-8 line (10.4167 MBd) for a
seabed-node modem. The ADC delivers two samples per symbol. We subtract the
echo of our own transmitter, condition the samples (AGC and baseline wander),
interpolate them onto the far end's symbol clock, filter them with a 32-tap T/2
FFE and cancel the remaining postcursor ISI with a 16-tap DFE whose tail is
extended by two first-order IIR sections and one biquad. Every decision leaves
the block at one fixed latency, because the link also carries time transfer.

This note fixes everything that can be seen at the ports and registers. The
reference model and the tests are written from it. Where it says "the model" it
means that a per-symbol bit-exact model must follow the rule given.

Block structure
---------------

.. code-block:: text

   adc_strobe ──► strobe      ──► echo       ──► line        ──► timing     ──► FFE ──► DFE and ──► dec_*
   adc_sample     supervisor      canceller      conditioner     recovery            slicer
   tx_strobe  ──► (pk_seq)        (pk_ec)        (pk_lc)         (pk_tr)      (pk_ffe)  (pk_dfe)
   tx_symbol                                       ▲  ▲                                  │
                                                   │  └──────── error, decision ─────────┤
   APB4 ◄──► pk_regs ◄──► pk_mon (banks A, P, C, G) ──► coefficients ──► pk_ffe, pk_dfe  │
                          pk_seq (sequencer, MSE, lock, alarm) ◄─────────────────────────┘

There is one clock (clk, 333.33 MHz). Every event is a one-cycle strobe on it.
Nothing stalls and there is no backpressure. The schedule is the flow control.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - EC_ENABLE
     - 0
     - 1 builds the echo canceller, 0 replaces it with one register
   * - TR_ENABLE
     - 0
     - 1 builds timing recovery, 0 replaces it with a matched delay of the same length
   * - BIQUAD_ENABLE
     - 1
     - 1 builds the biquad tail section, 0 leaves it out

The latency constant is the same in every build.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - description
   * - clk
     - in
     - 1
     - block clock, 333.33 MHz
   * - rst_n
     - in
     - 1
     - asynchronous reset, active low, deasserted through a two-flop synchronizer
   * - test_mode
     - in
     - 1
     - scan test mode, low in function. High bypasses the reset synchronizer, so rst_n
       drives every asynchronous reset of the block directly
   * - adc_strobe
     - in
     - 1
     - one-cycle strobe for adc_sample, nominally every 16 cycles
   * - adc_sample
     - in
     - 12
     - ADC sample, two's complement, full scale [-1, 1) (S12F11)
   * - tx_strobe
     - in
     - 1
     - one-cycle strobe for tx_symbol, nominally every 32 cycles
   * - tx_symbol
     - in
     - 3
     - local transmit symbol index d (level 2d - 7), for the echo path
   * - psel, penable, pwrite
     - in
     - 1
     - APB4 control
   * - paddr
     - in
     - 12
     - APB4 byte address, bits [1:0] ignored
   * - pwdata
     - in
     - 32
     - APB4 write data
   * - pstrb
     - in
     - 4
     - APB4 write strobes, must be 4'b1111 on a write
   * - pprot
     - in
     - 3
     - APB4 protection, ignored
   * - prdata
     - out
     - 32
     - APB4 read data, registered, zero outside the completing access phase of a read
   * - pready
     - out
     - 1
     - high except while the block is in reset and in a wait state (see "APB timing")
   * - pslverr
     - out
     - 1
     - error response, registered, high only in the completing access phase
   * - dec_strobe
     - out
     - 1
     - one-cycle strobe, one per emitted symbol
   * - dec_symbol
     - out
     - 3
     - decided symbol index d
   * - dec_soft
     - out
     - 12
     - soft value z, S12F8, in level units
   * - dec_error
     - out
     - 12
     - error e = z - L(reference), S12F8
   * - lock
     - out
     - 1
     - receiver locked
   * - alarm
     - out
     - 1
     - OR of the unmasked sticky alarm causes

dec_symbol, dec_soft and dec_error are valid in the dec_strobe cycle and hold
their value until the next dec_strobe. A restart, the internal one included,
clears them to zero at the end of its first cycle. lock and alarm are
registered levels.

Numbers and levels
------------------

A format SwFf is a w-bit two's-complement word with f fraction bits, and UwFf
the unsigned equivalent. A symbol index d = 0..7 stands for the level
L(d) = 2d - 7 for decisions and transmit symbols alike. Inside the equalizer,
signals are in level units (LU), where the PAM-8 levels are -7, -5, ..., 7.

We use these rounding and saturation operators throughout:

* ``floor(x / 2^n)`` is an arithmetic shift right by n.
* ``rnd(x, n) = floor((x + 2^(n-1)) / 2^n)`` rounds half up.
* ``sat(x, w)`` clamps x to [-2^(w-1), 2^(w-1) - 1]. ``usat(x, w)`` clamps to
  [0, 2^w - 1].

Every sum is formed exactly, at a width at which it cannot overflow, and
saturated once where the table below says. Each saturation that changes a
value increments the counter given, at most once per sample or symbol and
class, and sets EVENT.SAT.

.. list-table::
   :header-rows: 1

   * - signal
     - format
     - saturated by
     - counter
   * - echo residual r
     - S16F14
     - residual conversion
     - CNT_SAT_EC
   * - echo coefficient h
     - S24F23
     - coefficient update
     - CNT_SAT_EC
   * - AGC gain integrator
     - U24F16
     - integrator update
     - CNT_SAT_LC
   * - conditioned sample u
     - S16F10
     - BLW subtract
     - CNT_SAT_LC
   * - BLW estimate w
     - S24F18
     - integrator update
     - CNT_SAT_LC
   * - interpolant v
     - S16F10
     - Farrow output
     - CNT_SAT_TR
   * - FFE output y
     - S24F16
     - final sum
     - CNT_SAT_FFE
   * - feedback sum q, loop value z, error e
     - S24F16
     - each conversion
     - CNT_SAT_DFE
   * - tail state s
     - S32F16, biquad S32F(16 - B)
     - state update
     - CNT_SAT_TAIL
   * - adaptation accumulators
     - word formats
     - update
     - CNT_SAT_ADAPT

The MSE average and the AGC power detector are averages of bounded values and
cannot overflow, so they carry no saturation.

Timing and latency
------------------

Samples and interpolants
~~~~~~~~~~~~~~~~~~~~~~~~

The strobe supervisor places ADC strobes on a 16-cycle grid and transmit
strobes on a 32-cycle grid (see "Strobe faults"). Every ADC sample that passes
the supervisor is processed, and every interpolant carries a running number n,
counted from 0 at the first interpolant after reset or restart. Without timing
recovery the interpolant n is the conditioned ADC sample n itself. With timing
recovery it is formed at fraction mu after its basepoint b(n), the ADC sample at
or before the interpolation instant.

Symbol k ends on interpolant n_k = 2k + 1. FFE tap j of symbol k is
interpolant n_k - j, for every j, whatever slips occurred. An interpolant with a
negative number is zero. FFE tap 0 takes the newest interpolant and the cursor
is tap K (CURSOR register, 0..31).

Latency
~~~~~~~

The latency of symbol k runs from the ADC strobe of the basepoint of its cursor
interpolant, b(n_k - K), to its dec_strobe. It is exactly

    t(dec_strobe of k) = t(adc_strobe of b(n_k - K)) + LAT + 16 K,    LAT = 48 cycles,

in every build, for every tap mask, every cursor and every adaptation state.
Without timing recovery the basepoint of an interpolant is its own sample.

The block emits a dec_strobe for every symbol whose cursor interpolant exists,
that is for every k with n_k - K >= 0, starting with the first such symbol after
reset or restart. Earlier symbols are not computed.

The budget of the 48 cycles, counted from the strobe of the newest sample:

.. list-table::
   :header-rows: 1

   * - step
     - cycles
     - unit
   * - strobe supervisor input register
     - 1
     - pk_seq
   * - echo subtraction (estimate precomputed) or its bypass register
     - 1
     - pk_ec
   * - AGC multiply, BLW subtract, saturate
     - 3
     - pk_lc
   * - look-ahead of two strobes (32) and Farrow (4), or the matched delay
     - 36
     - pk_tr
   * - tap 0 product and final sum
     - 4
     - pk_ffe
   * - loop add, slicer and output register
     - 3
     - pk_dfe
   * - total
     - 48
     -

With timing recovery the newest sample of the usual cubic of interpolant n is
b(n) + 2, which arrives 32 cycles after the basepoint strobe. The schedule
allows symbol k to need ADC sample b(n_k - K) + K + 2 at the latest. Taps 1 to
31 must be ready 16 cycles earlier, when sample b(n_k - K) + K + 1 arrives. So
an interpolant that is tap t (t = 0 or 1) of symbol k, n = n_k - t, is formed
with the one-sided cubic on x[m-2 .. m+1] (m = b(n)) whenever

    b(n) - b(n_k - K) > K - t,

and with the usual cubic on x[m-1 .. m+2] otherwise. This happens only when a
+2 basepoint advance lies between the cursor and the interpolant. Zero advances
only make data early. Early interpolants wait in the FFE buffer, so the
schedule, and with it the latency, never moves. An interpolant that is tap 1 of
symbol k is not the newest of any symbol, so each interpolant is tap 0 or tap 1
of exactly one symbol and the rule gives it exactly one form.

Symbol schedule and bank window
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each symbol has two schedule strobes inside the block, anchored to the strobe
of its cursor basepoint a_k = t(adc_strobe of b(n_k - K)) + 16 K:

.. list-table::
   :header-rows: 1

   * - strobe
     - cycle
     - meaning
   * - pre
     - a_k + 25
     - interpolants n_k - 1 and older are available; the bank window opens
   * - fin
     - a_k + 41
     - interpolant n_k is available
   * - dec_strobe
     - a_k + 48
     - decision, soft value and error at the ports

Without timing recovery pre is the cycle in which interpolant n_k - 1 leaves
the matched delay and fin the cycle in which n_k does, 16 cycles later.

The bank window of symbol k is the 8 cycles from pre to pre + 7. Every
coefficient that symbol k uses (FFE, DFE, tail gains and poles) is read from
the active bank A in its window, and stages after the window carry the values
they need. The boundary of window k is the clock edge at the end of cycle
pre + 7. Every change of bank A, of the pending bank P and of the configuration
that the datapath reads (masks, tail start counts, rmax) takes effect at a
boundary, so one symbol never sees two banks.

Symbols are 32 cycles apart, or 16 or 48 around a slip. Windows never overlap,
because the shortest spacing is 16 cycles. A symbol at 16-cycle spacing has
its pre strobe in the fin cycle of the symbol before it.

Inside the block the timing unit passes one symbol number (n_k) with each
strobe. When a pre and a fin fall in one cycle the number is that of the symbol
whose window opens, and the FFE takes the number of the finishing symbol from
its own pre.

Timing recovery guarantees that two slips are at least 64 interpolants apart,
so two consecutive symbol spacings are never both 16 cycles.

Strobe faults
~~~~~~~~~~~~~

The first ADC strobe after reset or restart fixes the ADC grid, and the first
transmit strobe fixes the transmit grid. Afterwards:

* A strobe on a grid point (16 cycles, or 32 for transmit, after the last grid
  point) is taken.
* A strobe off the grid is dropped. CNT_ADC_SPACING (CNT_TX_SPACING) counts it
  and the alarm cause ADC_STROBE (TX_STROBE) is set.
* A grid point without a strobe is processed as a missing sample of value 0
  (or a missing transmit symbol of level 0), in its own slot, so the schedule
  holds. CNT_ADC_MISSING (CNT_TX_MISSING) counts it and the cause ADC_STROBE
  (TX_STROBE) is set.
* The ADC watchdog fires when more than 32 cycles pass after a taken strobe
  without another, that is in cycle t + 33 after a strobe at t, and the
  transmit watchdog when more than 64 pass. Inserted missing samples do not
  restart a watchdog. After reset or restart a watchdog counts from the first
  cycle after restart ends, as if a strobe had been taken in the last restart
  cycle. The cause ADC_WDOG (TX_WDOG) is set and lock is cleared (see "Lock").
  The watchdog stays expired until the next taken strobe. The grid is kept, so
  strobes that come back on the grid are taken again. Strobes off the old grid
  are dropped until the next restart.

The transmit grid and watchdog exist only in builds with EC_ENABLE = 1. Without
the echo canceller tx_strobe and tx_symbol are ignored.

Coefficient banks
-----------------

A bank is 55 words of 24 bits, stored in S24 at the precision below. The
datapath uses the upper bits of FIR coefficients and gains, and the poles
exactly as stored.

.. list-table::
   :header-rows: 1

   * - word
     - contents
     - stored format
     - datapath value
   * - 0 to 31
     - FFE c0 to c31
     - S24F21
     - c = floor(word / 2^6), S18F15
   * - 32 to 47
     - DFE b1 to b16
     - S24F21
     - b = floor(word / 2^6), S18F15
   * - 48, 49, 50
     - tail gains g1, g2 (first order), gb (biquad)
     - S24F23
     - g = floor(word / 2^6), S18F17
   * - 51, 52
     - poles p1, p2
     - S24F22
     - as stored
   * - 53, 54
     - biquad a1, a2 (z^2 + a1 z + a2)
     - S24F22
     - as stored

In builds with BIQUAD_ENABLE = 0, words 50, 53 and 54 read as zero in every
bank, and writes to them are ignored.

pk_mon holds four banks: active A (the one the datapath reads), pending P (the
adaptation proposal), candidate C and last good G. pk_regs holds the shadow S,
the only bank that software reads and writes. All banks are zero after reset.

Bank events
~~~~~~~~~~~

Several events can meet on one boundary. They are applied in this order, each
seeing the result of the ones before:

.. list-table::
   :header-rows: 1

   * - order
     - event
     - action at the boundary
   * - 1
     - rmax change ready
     - rmax, 1/rmax and the projected A, P, C and G are applied together
   * - 2
     - rollback armed
     - A and P take G, C is discarded
   * - 3
     - commit pending, test done
     - A and P take S if S passed the region test, else the commit is refused
   * - 4
     - capture pending
     - S takes A
   * - 5
     - adaptation proposal
     - A takes P if its poles passed or were projected, else the proposal is rejected (see "Proposals")
   * - 6
     - snapshot
     - C takes A as it was before this boundary, or G takes C

Outcomes of requests that meet:

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - commit and rollback at one boundary
     - the rollback lands, the commit waits and resolves at the next boundary, tested as usual
   * - commit and rmax change
     - cannot meet: CMD.COMMIT gets PSLVERR while an rmax change is pending, and a write of RMAX gets PSLVERR while a commit is pending
   * - commit and capture
     - cannot meet: each gets PSLVERR while the other, or a second of its kind, is pending
   * - capture and rollback at one boundary
     - S takes A after the rollback, so software sees the restored bank
   * - capture and rmax change at one boundary
     - S takes the projected A
   * - adaptation proposal and any higher event
     - the proposal is discarded and adaptation continues from the new A
   * - snapshot and rollback
     - an armed rollback discards C and stops snapshots until lock returns
   * - two rollbacks
     - a rollback armed while another is armed is merged with it
   * - rmax write while an rmax change is pending
     - PSLVERR
   * - any of them and restart
     - see "Soft restart"

Proposals
~~~~~~~~~

After the events of every boundary P equals A, and the adaptation engine then
writes its next proposal into P (see "Adaptation"). The proposal of symbol k
resolves at boundary k + 2 as event 5. A proposal that meets an rmax change, a
rollback or a commit at that boundary is discarded. Otherwise its poles are
region-tested against the rmax in force before the boundary, so a pole outside
the region never reaches A:

* If they pass, A takes P.
* If they fail and CTRL.REJECT_MODE is clear, the poles are projected and
  retested as under "Region test and projection". If the projected set passes,
  A takes P with the projected poles and CNT_PROJECT counts.
* Otherwise the proposal is rejected and CNT_REJECT counts. A keeps its own
  poles and takes the FFE, DFE and gain words of P, so training of the other
  groups goes on. With STATUS.SNAP_VALID set a rollback is armed and lands at
  boundary k + 3.

Only poles are tested. FFE, DFE and gain words of a proposal always pass.
Reject mode suits channels whose tail poles stay well inside rmax. On a channel
that drives a pole to the boundary every outward step is rejected, and with a
valid snapshot each rejection arms a rollback (counted towards
ROLLBACK_CFG.LIMIT), so such a channel needs project mode.

Commit and capture
~~~~~~~~~~~~~~~~~~

Requests are timed from the access phase of their APB write, cycle t. A write
of CMD.COMMIT starts the region test of the poles in S, against the rmax in
force. The commit resolves at the first boundary whose last window cycle is
t + 8 or later, unless a rollback lands at that boundary, in which case it
resolves at the next one. If S passed, A and P take S,
EVENT.COMMIT_DONE is set and any adaptation proposal at that boundary is
discarded. If S failed, the commit is refused: A and P are untouched,
EVENT.COMMIT_REFUSED is set and CNT_COMMIT_REFUSED counts it. An APB commit is
never projected.

A write of CMD.CAPTURE makes S take A at the first boundary whose last window
cycle is t + 1 or later, after any rollback at that boundary.
EVENT.CAPTURE_DONE is then set.

A request resolves at its boundary edge, and A, P and the datapath see the
result from the next cycle. Software sees it one cycle later, for commits,
captures, rollbacks and rmax changes alike: the request
stays pending through the cycle after the edge, and its EVENT bit and, for a
capture, the new contents of S are visible from the second cycle after the
edge. While a request is pending, STATUS.COMMIT_PEND (STATUS.CAPTURE_PEND) is
set, and these accesses get PSLVERR and change nothing: a write to S, a second
CMD.COMMIT, a CMD.CAPTURE, and during a capture also every read of S. An
access is refused when the request is pending in its decode cycle (see "APB
timing"). Reads of S during a commit return S, which is the set under test.
The flags rise in the cycle after the access phase of the request, which is
the earliest setup phase of the next transfer, so a second request right
behind the first is refused. A commit therefore
lands exactly the set that was tested, and a capture overwrites no write that
software believes done.

Region test and projection
~~~~~~~~~~~~~~~~~~~~~~~~~~

Let R be rmax in U22F22 (RMAX register) and p1, p2, a1, a2 the stored words
(S24F22). The region test is exact integer arithmetic on these values, with
every product kept at full width:

* first-order sections: \|p1\| <= R and \|p2\| <= R;
* biquad (only when BIQUAD_ENABLE = 1): \|a2\| * 2^22 < R^2 and
  \|a1\| * R < R^2 + a2 * 2^22.

A set passes when all conditions hold. The monitor keeps INV = floor(2^44 / R),
computed without a divide operator when rmax changes. Projection, applied to a
set that failed:

#. p1 and p2: a value with \|p\| > R becomes sign(p) * R.
#. a2: if \|a2\| * 2^22 >= R^2, a2 becomes sign(a2) * (ceil(R^2 / 2^22) - 1).
#. a1: if \|a1\| * R >= R^2 + a2 * 2^22 (with a2 already projected), \|a1\| becomes
   max(0, R + floor(a2 * INV / 2^22) - 2), keeping the sign of a1. The value
   can fall below zero only with a2 at its negative bound, where a1 = 0 passes.
#. The projected set is tested again. It passes or fails as a whole.

rmax must lie in [0.5, 1 - 2^-12], that is 0x200000 to 0x3FFC00. A write
outside it gets PSLVERR.

rmax change
~~~~~~~~~~~

A write of RMAX sets STATUS.RMAX_PEND. The monitor computes INV for the new
value, then projects and retests copies of A, P, C and G under it (G and C only
when they hold a bank). A copy that still fails gets zero poles (p1 = p2 = a1 =
a2 = 0), which always pass. The copies follow the banks: any change of A, P,
C or G at a boundary (a rollback, a commit, a snapshot or a proposal) starts
the projection of the changed banks again, so the copies applied are always
those of the banks as they stand at the applying boundary. At the first
boundary after all of this is done, the new rmax, INV and the four copies are
applied together and EVENT.RMAX_DONE is set. Until then the old rmax and banks
are in force. The change takes at most 64 cycles after the write or after the
last bank change, whichever is later.

Snapshots
~~~~~~~~~

Snapshots run only while CTRL.SNAP_EN is set, the sequencer is in DATA,
snapshots are not stopped and no rollback is armed. Let M be the MSE after the
latest decision and T = THR_SNAP.

* When C is empty and M < T at a boundary, C takes A as it was before that
  boundary and a count starts at 0.
* After every later decision, if M < T the count increments, else C is
  discarded.
* G takes C at the first boundary at which the count is at least
  max(SNAP_COUNT, 4 * 2^m), with m = MSE_CFG.SHIFT. The MSE then in force is
  saved with it (register GOOD_MSE), STATUS.SNAP_VALID is set and C is
  emptied. Decisions between the count being reached and that boundary are not
  looked at.
* While snapshots are not running, C and its count are held. Only a rollback
  that lands or a restart discards C.
* At the boundary of an rmax change, C and G take the projected copies, and a
  snapshot taken at that boundary takes the projected A, so no snapshot can
  hold poles outside the rmax in force.

Rollback
~~~~~~~~

A rollback can be requested by CMD.ROLLBACK, by the MSE cause, by a rejected
adaptation proposal (see "Proposals") and by tail-state saturation past the
programmed count (see "Tail sections"). It is armed only when STATUS.SNAP_VALID
is set. Without a valid snapshot, CMD.ROLLBACK gets PSLVERR, the MSE cause is
ignored, a rejected proposal only keeps A's poles, and tail saturation only
clears its section.

An armed rollback lands at the first boundary whose last window cycle is at
least one cycle after the request (priority 2). A request by the MSE cause is
made in the cycle after the dec_strobe of the decision that crossed. At that
boundary A and P take G, C is discarded, snapshots stop until lock returns,
EVENT.ROLLBACK_DONE and the alarm cause ROLLBACK are set, and CNT_ROLLBACK
counts it. The sequencer then reloads the MSE with GOOD_MSE, drops lock, clears
the MSE qualifier (STATUS.ARMED) and starts the hold (see "Lock"). A decision
whose MSE update meets the reload is averaged and tested first, and M is
GOOD_MSE after both. The adaptation engine clears its sensitivities. Tail
states are kept, because they are sums of past decisions and stay valid under
the restored poles. Only a section whose own saturation armed the rollback is
cleared. A rollback lands within 2 symbols of its request, inside the 4 the
requirements allow.

The MSE cause requests a rollback when STATUS.ARMED is set, the hold is over
and the MSE crosses THR_ROLLBACK upward (previous M <= THR_ROLLBACK, new M >
THR_ROLLBACK). STATUS.ARMED is set when lock asserts and cleared by a rollback,
a restart or a reset, so a lock that drops on its own hysteresis does not
disable the rollback.

Datapath
--------

The formulas below define the bit-exact behaviour. Each unit works once per
sample or once per symbol.

Echo canceller
~~~~~~~~~~~~~~

Without the echo canceller (EC_ENABLE = 0) the residual is r = x * 8, the ADC
sample moved to S16F14, one register later.

With it, the canceller holds 192 coefficients h[p][j], S24F23, 96 taps j for
each T/2 phase p. The estimate uses the upper 16 bits of each coefficient, and
the lower 8 bits let the small steps of the last gear average out. Without
them every update would move a tap by at least 2^-15 per unit of level, which
leaves a residual echo noise that stops training on long lines.

ADC samples are numbered m = 0, 1, ... from the first sample after reset or
restart, and transmit symbols i = 0, 1, ... in the same way, both counting the
missing ones that the strobe supervisor inserts. Sample m has phase
p = m mod 2. We write a_m for the cycle of the ADC strobe of sample m and b_i
for the cycle of the transmit strobe of symbol i (for an inserted sample or
symbol, its grid point). t(i) is the level of symbol i, with
t(i) = 0 for a missing symbol and for i < 0, and i_m is the newest symbol with
b_i <= a_m - 2. The estimate and residual of sample m are

    echo_m = sum_{j=0..95} v_m[j] * t(i_m - j)                  (S26F15, exact)
    r_m    = sat(x_m * 8 - floor(echo_m / 2), 16)               (S16F14)

where v_m[j] = floor(h[p][j] / 2^8) (S16F15), taken from tap j of phase p as it
stands right after the update of sample m - 2 has landed on it (see "Update"
below). Samples 0 and 1 have no earlier
sample of their phase, so echo_0 = echo_1 = 0. A missing ADC sample has
r_m = 0, makes no update and does not saturate.

The products are shift-and-add, because \|t\| <= 7. Once the transmit grid is
set it delivers one symbol every 32 cycles, so symbol i_m is the only one that
can arrive after the update of sample m - 2 has started. The canceller sums the
other 95 terms ahead of the strobe and adds the newest term in the subtract
cycle. The margin of 2 cycles on i_m lets that term be formed in a register
before the subtract cycle.

Update
^^^^^^

Sign-error LMS updates the taps of one phase per sample. The error comes from
one of two sources:

* the residual r_m of the sample itself, from reset or restart until the
  switch (see "Error source switch");
* the sign of the symbol error of a decision, dec_error of symbol k, after the
  switch.

The residual carries the far-end signal. Once the far end talks and its eye is
open, the far end alone decides the sign of r_m and the residual source levels
off near -23 dB of misadjustment, where the hand-over needs about -30 dB. The
symbol error no longer contains the far-end symbols, but it sees the residual
echo through the interpolator and the FFE, several symbols late. Its update
therefore uses the transmit levels filtered by the FFE taps as the regressor,
and a finer step.

Both sources use the same sweep. When sample m is updated, every tap j of its
phase p changes by

    h[p][j] = sat(h[p][j] + sgn(err_m) * g_m[j] * 2^(15 - s), 24)

with sgn(0) = 0 and s the step shift of the gear of sample m. With the residual
source err_m = r_m and g_m[j] = t(i_m - j), the level of the symbol (0 for a
missing symbol). With the symbol-error source err_m = dec_error of the symbol
chosen for sample m and g_m[j] is -1, 0 or 1 (see "Symbol-error regressor").
The change is in LSBs of h (2^-23), so a tap moves by \|g\| * 2^-(s + 8), from
7 * 2^-8 at s = 0 down to 2^-23 for \|g\| = 1 at s = 15. The product is formed
by shift and add, and the sum saturates to the S24F23 range before it is
stored. The taps are updated six at a time. The update of taps 6q to 6q + 5
(q = 0..15) lands at the clock edge that ends cycle a_m + 2 + q, and
v_{m+2}[j] is the value of the tap right after that edge. The two phases
alternate, so the store serves six reads and six writes for the update in
every cycle.

Sample m is updated when it is not missing and, in cycle a_m + 1,
EC_CFG.ADAPT_EN is set, EC_CFG.FREEZE is clear and, with the symbol-error
source, a symbol is chosen for it. An EC_CFG or EC_ERR_GEAR write with its
access phase at or before a_m is therefore in force for sample m.

Let c_m be the number of samples updated since the latest of reset, restart,
the switch and the last sample that found ADAPT_EN clear. With the residual
source sample m uses the step shift EC_CFG.SH0 while c_m < 1024 LEN0, SH1
while c_m < 1024 (LEN0 + LEN1), and SH2 after that, with LEN0 and LEN1 of
EC_CFG. With the symbol-error source the same rule takes SH0, SH1, SH2, LEN0
and LEN1 from EC_ERR_GEAR. FREEZE holds c_m, so adaptation resumes in the gear
it left. Clearing ADAPT_EN starts the schedule of the source in force again
from gear 0.

With the residual source a tap moves \|t\| steps per update, 4 on average over
the PAM-8 levels, so its mean movement is about two shifts above the step of
its gear. With the symbol-error source it moves one step.

A sample counts once in CNT_SAT_EC if its residual or the update of any of its
taps saturates. The count is made at the edge that ends cycle a_m + 18.

.. list-table::
   :header-rows: 1

   * - cycle
     - echo canceller, sample m of phase p
   * - a_m
     - ADC strobe, and dec_strobe of symbol k when d_k = m
   * - a_m + 1
     - r_m formed, the newest transmit term added last; EC_CFG, EC_ERR_GEAR,
       the source, the gear and the symbol chosen for sample m taken
   * - a_m + 2 + q, q = 0..15
     - update of taps 6q to 6q + 5 of phase p lands at the end of the cycle
   * - a_m + 18
     - CNT_SAT_EC counts sample m
   * - a_m + 33
     - r_{m+2} formed from v_{m+2}

Error source switch
^^^^^^^^^^^^^^^^^^^

EC_ERR.STATE names the sequencer state from which decisions count towards the
switch, and EC_ERR.AFTER how many of them, in units of 64. With STATE = 0, 6 or
7 no decision counts and the residual source stays in force. STATE = 0 is the
reset value. With STATE from 1 to 5 a decision counts when the sequencer state
in its dec_strobe cycle has a code from STATE to 5 (DATA). This is the state
that set the mode of the symbol, unless a budget ran out since. The count is 14
bits wide and never wraps, because it stops at the switch and 64 AFTER is at
most 16,320. The switch happens at the end of the dec_strobe cycle of the first
counting decision at which the count, with that decision included, is at least
64 AFTER. A write that lowers AFTER below the count, or that sets STATE from 0
during DATA, therefore switches at the next counting decision. From the switch
until restart or reset the symbol-error source is in force. Sample m uses the
source in force in cycle a_m + 1, so the first sample updated from a symbol
error is d_k of the decision that switched (see "Decision samples"), and it
uses that decision. Each decision is counted under EC_ERR as it stands in its
dec_strobe cycle, so a write with its access phase before that cycle applies to
it.

We use STATE = 2 (BLIND) and AFTER = 16, so the canceller changes source 1,024
decisions into the blind start, once the AGC has settled and the two-level
decisions are usable. Writes of EC_ERR do not undo a switch that has happened.
The count and the switch are cleared by reset and restart only. EC_CFG.ADAPT_EN
and FREEZE do not stop the count.

Decision samples
^^^^^^^^^^^^^^^^

The dec_strobe of symbol k falls exactly on the grid point of an ADC sample,
because it comes LAT + 16 K = 16 (K + 3) cycles after the strobe of the cursor
basepoint b(n_k - K). We call that sample d_k = b(n_k - K) + K + 3. Let
h_k = 1 when the cursor interpolant lies at least half a sample after its
basepoint (mu(n_k - K) >= 2^31), else h_k = 0. Without timing recovery
h_k = 0. The sample nearest the cursor interpolant is then b(n_k - K) + h_k,
and the sample top_k = d_k - 3 + h_k sits K samples after it, near tap 0.

With the symbol-error source sample m is given a symbol as follows:

* the symbol k with d_k = m, if there is one;
* else the symbol k with d_k = m - 1, if there is one;
* else none, and sample m is not updated.

Symbols are normally 32 cycles apart, so symbol k updates the phase of d_k in
the sweep of sample d_k and the other phase in the sweep of d_k + 1. Around a
slip (the cursor basepoint moves by 0 or 2 samples instead of 1) two symbols
can be 16 cycles apart, and then the second phase of the older symbol is never
updated. When they are 48 cycles apart, sample d_k + 2 is not updated.

Symbol-error regressor
^^^^^^^^^^^^^^^^^^^^^^

For every transmit symbol i the canceller keeps two filtered levels, the
transmit levels through the even and through the odd FFE taps:

    F_0(i) = sum_{l=0..15} q_{2l} * t(i - l)
    F_1(i) = sum_{l=0..15} q_{2l+1} * t(i - l)                     (exact)

with q_j = floor(c_j / 2^11) (S7F4), c_j the datapath coefficient of FFE tap j
(S18F15, the upper 18 bits of its word in bank A), and q_j = 0 for a tap that
the FFE mask in force for the datapath disables. F_0(i) and F_1(i) are formed
for every symbol that enters the canceller, missing ones included (t = 0),
from bank A and the FFE mask as they stand in cycle b_i + 1, in which symbol i
enters. The canceller accumulates one product of each tap parity per cycle
over the next 16 cycles, and F_0(i) and F_1(i) enter the filtered history at
boundary i + 1, together with the next symbol. F(i) = 0 for i < 0 and for
every symbol before reset or restart. The products are formed by shift and
add, and only sgn(F) is kept.

Let k be the symbol chosen for sample m and h = h_k. The regressor of tap j is

    g_m[j] = sgn(F_{1-h}(i_m - 2 + h - j))      when d_k = m
    g_m[j] = sgn(F_h(i_m - 2 - j))              when d_k = m - 1

Tap j' of the FFE takes the residual of sample top_k - j' when every
interpolant lies nearest its own sample, and the samples of phase p come from
FFE taps of one parity only, so g_m follows the path from the ADC sample
through the interpolator and the FFE to the slicer to within half a sample.
The regressor reaches back to symbol i_m - 112, which the canceller keeps in
its level and filtered histories.

A fixed sign per phase, or a sign taken from the FFE taps next to the cursor,
does not follow the path on long lines. Those FFEs spread their energy over
many taps of alternating sign, so the loop gain of such an update changes sign
inside the band and the canceller diverges.

Step of the symbol-error source
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The update of symbol k reaches the taps 16 (K + 3) cycles after the cursor
basepoint, up to 17 symbols, and its effect on the slicer is seen only in
later decisions. That delay cuts the loop gain at which the update stays
stable to about 0.09 of the undelayed value, so gear 0 of EC_ERR_GEAR starts
four shifts (a factor of 16) below the step an undelayed loop could take. In a
float64 run of 16,000 symbols on ch33 at mu = 0.4 (PAM-8 data from symbol
12,000, otherwise as in "Design basis"), gear shifts of 4, 6 and 8 ended at a
slicer misadjustment of -20.0 dB, and -20.4 dB with the full delay, while 8,
10 and 12 ended at -44.9 and -44.6 dB.

We use EC_ERR_GEAR = 0x0E02_CA80: SH0 8 for 2,048 updated samples (1,024
symbols), SH1 10 up to 16,384, then SH2 12.

Special cases
^^^^^^^^^^^^^

* Freeze. EC_CFG.FREEZE stops the updates of both sources and holds c_m. The
  switch count goes on. The freeze of the adaptation engine (FREEZE.THR) does
  not apply to the canceller.
* Impulse burst. A symbol moves a tap by one step at most, whatever the size
  of its error, so a burst of B symbols moves a tap by at most B steps of the
  gear in force. The residual source moves a tap by at most 7 steps per sample.
* Slip. Handled by the choice of symbols above. The regressor follows the
  slip through d_k and h_k, and no update is repeated.
* Transmit strobe faults. A missing transmit symbol has t = 0 in the estimate,
  in the residual update and in F. A strobe dropped off the grid is replaced
  by the missing symbol at its grid point.
* Missing ADC sample. It is not updated, so the symbol chosen for it loses the
  update of that phase.
* Restart. Restart clears the switch and its count, c_m, both histories and the
  symbols waiting for a sample. Decisions before restart are never used.

Design basis
^^^^^^^^^^^^

The float64 model ``dv/python/pk_float_echo.py`` (``make float_echo``) runs the
canceller on the echo channels with the strongest FFE boost (ch33 and ch17,
30.4 and 28.6 dB of loss at half the symbol rate) and on ch27 of ec_converge,
with the echo 9 dB above the far-end signal as in ec_converge, AWGN of 0.002
and the far end talking from the first symbol: two-level decisions for 3,000
symbols, the two-level PRBS until symbol 20,000, then PAM-8 data. The equalizer
is the MMSE FFE, DFE and tail bank of each interpolator fraction, the timing is
ideal, and the residual source uses shifts 6, 8 and 10 until the switch at
symbol 2,048. The symbol-error gears are those above. We measure the
misadjustment at the slicer: the power of the residual echo through the
interpolator and the FFE over that of the whole echo through the same path.
The hand-over needs -30 dB.

.. list-table::
   :header-rows: 1

   * - channel
     - fraction or offset
     - slicer misadjustment at symbol 9,000
     - at symbol 30,000
     - MSE at symbol 30,000
   * - ch33
     - mu = 0, 0.2, 0.4, 0.6, 0.8, 0.95
     - -42.7 to -43.4 dB
     - -46.5 to -47.0 dB
     - -25.6 to -26.3 dB
   * - ch33
     - +200 ppm, -200 ppm
     - -42.2, -42.1 dB
     - -46.1, -44.4 dB
     - -25.4, -24.7 dB
   * - ch17
     - mu = 0, 0.2, 0.4, 0.6, 0.8, 0.95
     - -44.0 to -44.9 dB
     - -51.1 to -51.8 dB
     - -26.0 to -27.0 dB
   * - ch17
     - +200 ppm, -200 ppm
     - -44.0, -43.4 dB
     - -50.2, -46.8 dB
     - -26.2, -24.1 dB
   * - ch27
     - mu = 0, 0.2, 0.4, 0.6, 0.8, 0.95
     - -44.4 to -45.7 dB
     - -52.1 to -53.0 dB
     - -32.8 to -34.7 dB
   * - ch27
     - +200 ppm, -200 ppm
     - -43.3, -38.9 dB
     - -44.1, -42.9 dB
     - -30.6, -31.0 dB

Every run is below -30 dB by symbol 9,000, 7,000 symbols after the switch, and
stays there. The worst value after symbol 9,000 in the reports every 4,000
symbols is -34.2 dB (ch27 at -200 ppm). The coefficient misadjustment stays
between -19.6 and -25.4 dB, near where the residual source left it, because the
part of the echo that the FFE does not pass to the slicer is invisible to the
symbol error. The model applies the update of symbol k to both phases at
sample d_k, up to two samples before the block does. On ch33 at mu = 0.5 it
was run again with the update a further 27 samples late (the 17 symbols of
K = 31). It ended at -46.6 dB, and at -46.1 and -44.2 dB at +200 and -200 ppm,
as without the added delay.

The same runs with the regressor signs taken from the path weight of the two
samples around the cursor (interpolator weights times FFE taps K - 2 to
K + 2) end at a slicer misadjustment of +1.7 to +9.4 dB on ch33 and ch17 for
mu up to 0.8 and at both offsets, near -15 to -19 dB at mu = 0.95, and between
-19.1 and -22.6 dB on ch27 for mu up to 0.4 and at +200 ppm. Fixed per-phase
signs end between -19.0 and +7.2 dB on ch33 and between -19.9 and -31.4 dB on
ch27.

Coefficient access
^^^^^^^^^^^^^^^^^^

EC_COEF maps h[p][j] to 0x400 + 4 (96 p + j). A write takes pwdata[23:0], is
held pending and lands at a transmit boundary. Boundary i is the clock edge
that ends cycle b_i + 1, at which symbol i enters the canceller. A write whose
access phase is cycle t lands at the edge that ends the first cycle u > t that
is

* a boundary cycle b_i + 1,
* a restart cycle, or
* a cycle before the first boundary cycle after reset or restart, when there is
  no transmit grid yet.

With a transmit grid a write therefore lands within 32 cycles, and without one
or during restart at the end of the cycle after its access phase. The written
value replaces the coefficient at that edge.

A write is pending from the cycle after its access phase through cycle u. A
write to the window whose decode cycle (see "APB timing") finds an earlier
write pending gets PSLVERR and changes nothing. Writes whose access phases are
34 or more cycles apart are never refused.

A read returns h[p][j] sign-extended to 32 bits, as it stands after the edge
that ends the decode cycle of the read. When a write to the same coefficient is
pending in the decode cycle, the read returns the written value instead. Reads
are answered in their access phase and never get PSLVERR.

Requests that meet on one coefficient:

.. list-table::
   :header-rows: 1

   * - requests
     - outcome
   * - update and write landing at the same edge
     - the update is applied first and the write replaces its result, so the
       tap and v_{m+2}[j] take the written value
   * - write landing after the update of sample m and before r_{m+2} is formed
     - echo_{m+2} uses the updated value, the next update of the tap starts
       from the written value, and echo_{m+4} is the first estimate to use it
   * - two writes before one boundary
     - the second gets PSLVERR, the first lands
   * - read after a write, before the write lands
     - returns the written value
   * - write pending when restart begins
     - lands at the end of the first restart cycle

Restart and reset
^^^^^^^^^^^^^^^^^

Restart clears the transmit history (earlier symbols count as t = 0), the
filtered history, the numbering of samples and symbols, the partial estimates,
the gear count, the error source switch and its count, and the symbols waiting
for a sample.
Restart cycles are the cycles in which CTRL.RESTART is set, from the cycle
after the access phase that sets it, and the cycle of an internal restart. An
update whose edge ends a restart cycle is dropped, so restart can cut the
update of a sample short, and the taps updated before it keep their update.
The count in CNT_SAT_EC of such a sample is made at the edge that ends the
cycle after the first restart cycle, from its residual and the taps updated
before restart. A sample or transmit symbol whose strobe is in the last cycle
before restart is ignored, because it would reach the canceller in the first
restart cycle.

The coefficients, EC_CFG, EC_ERR and EC_ERR_GEAR are kept through restart,
like the rest of the configuration. Reset clears every coefficient to zero.

Line conditioner
~~~~~~~~~~~~~~~~

For every sample, with G the gain (U16F8, the upper 16 bits of the integrator
A_agc, U24F16) and w the BLW estimate (S24F18):

    a = rnd(r * G, 12)                    (S16F10 before saturation)
    u = sat(a - rnd(w, 8), 16)            (S16F10)

The power detector P_agc (U24F18) and the gain integrator then update with u,
so the gain of sample m + 1 includes the update of sample m:

    P_agc = P_agc + floor(((\|u\| * 2^8) - P_agc) / 2^6)
    A_agc = usat(A_agc + floor((AGC_TARGET * 2^8 - P_agc) / 2^s), 24)

where the new P_agc is used and s is the AGC gear shift: AGC_GEAR.SH0 for the
first AGC_GEAR.LEN0 * 16 samples after the sequencer enters AGC, AGC_GEAR.SH1
after. The gain is frozen (A_agc unchanged, P_agc still updated) in IDLE and
FAIL, in DATA unless CTRL.AGC_TRACK is set, and always while CTRL.AGC_FREEZE is
set. The gain integrator of sample m uses AGC_TARGET and AGC_GEAR as they
stand in cycle a_m + 8 (a_m being the cycle of its ADC strobe), and the
sequencer state in force in cycle a_m + 9.

A write of AGC_GAIN with its access phase in cycle t sets A_agc = value * 2^8
at the edge that ends t and drops the pending updates of earlier samples. The
sample whose strobe is in cycle t - 1 or later is the first to use the written
gain, and the integrator continues from it. Writes of CTRL.AGC_FREEZE and
CTRL.AGC_TRACK outside restart take effect within 16 cycles, but which sample
they reach first is not specified. A bit-exact comparison therefore makes
these writes during restart.

The BLW estimate is updated once per symbol, with the loop error e_k of the
decision (S24F16), when CTRL.BLW_EN is set:

    w = sat(w + floor(e_k * 4 / 2^BLW_CFG.MU) - (L ? floor(w / 2^L) : 0), 24)

with L = BLW_CFG.LEAK (0 means no leak). A sample whose strobe is in the
dec_strobe cycle of symbol k, or later, uses the estimate updated by symbol k.
Samples with earlier strobes use the earlier estimate.

Timing recovery
~~~~~~~~~~~~~~~

Without timing recovery (TR_ENABLE = 0) the interpolant n is u of ADC sample n,
36 cycles later, and the block never slips.

With it, an NCO places interpolant n at fraction mu(n) after its basepoint
b(n), a cubic Lagrange interpolator forms its value v(n) from four conditioned
samples, and a Mueller-Muller detector with a PI loop steers the NCO step from
the decisions. ADC samples are numbered like interpolants, from 0 at the first
sample after reset or restart, and x[m] is u of sample m (zero for m < 0).

NCO
^^^

The phase mu is U32F32 in samples and the step correction delta is in units of
2^-32 sample per interpolant. After reset and restart b(0) = 0 and
mu(0) = TR_CFG.MU0 * 2^24. From interpolant n to n + 1, with
p = mu(n) + delta:

* p >= 2^32: mu(n + 1) = p - 2^32 and b(n + 1) = b(n) + 2;
* p < 0: mu(n + 1) = p + 2^32 and b(n + 1) = b(n);
* otherwise mu(n + 1) = p and b(n + 1) = b(n) + 1.

An interpolant whose basepoint advance is 0 or 2 is a slip. A zero advance
gives two interpolants from one basepoint. The step limit has two parts:

* delta is clamped to +/-2^24 (1/256 sample, about 3,900 ppm);
* a wrap that would make interpolant n + 1 a slip while n + 1 - l <= 63, l
  being the last slip since reset or restart, is suppressed: mu(n + 1) becomes
  2^32 - 1 (for p >= 2^32) or 0 (for p < 0) and the advance is 1.

Slips are therefore at least 64 interpolants apart, the net advance over any 32
interpolants is within one sample of nominal, and at most one slip lies between
the cursor and the newest tap of a symbol.

Interpolator
^^^^^^^^^^^^

Let M = floor(mu(n) / 2^20) (U12F12) and m = b(n). The coefficients are S17F15
and are computed exactly in this order:

    A  = rnd(M * (M - 4096), 9)               mu (mu - 1)
    C  = rnd(A * M, 12)                       mu^2 (mu - 1)
    F2 = rnd((C + A) * 5461, 15)              mu (mu - 1) (mu + 1) / 6
    G1 = rnd((C + 4 * A) * 5461, 15) + 8 * M  mu (mu + 1) (mu + 2) / 6

where 5461 = round(2^15 / 6). With w_0 .. w_3 the four samples of the form,
oldest first, the two forms use:

.. list-table::
   :header-rows: 1

   * - form
     - w_0 .. w_3
     - h_0
     - h_1
     - h_2
     - h_3
   * - usual
     - x[m-1] .. x[m+2]
     - rnd(A, 1) - F2
     - 2^15 - h_0 - h_2 - h_3
     - 8 * M - rnd(C, 1)
     - F2
   * - one-sided
     - x[m-2] .. x[m+1]
     - -F2
     - rnd(C, 1) + A
     - 2^15 - h_0 - h_1 - h_3
     - G1

and

    v(n) = sat(rnd(h_0 w_0 + h_1 w_1 + h_2 w_2 + h_3 w_3, 15), 16)      (S16F10)

The sum is exact and is rounded and saturated once. The coefficients of each
form sum to 2^15, and M = 0 gives v(n) = x[m] in either form, so with
MU0 = 0 and the loop off the interpolants equal those of the matched delay. An
interpolant that saturates counts once in CNT_SAT_TR.

The form follows the one-sided rule of "Latency". With the slip spacing above
the rule reduces to this: interpolant n, tap t of symbol k, is one-sided
exactly when a slip with advance 2 lies at an interpolant s with
n_k - K < s <= n, or when K = 0, t = 1 and n + 1 has advance 0. Interpolants
of symbols that are not computed (n_k < K) use the usual form.

The newest sample's product is added last. Interpolant n leaves the
interpolator 4 cycles after its newest sample (b(n) + 2, or b(n) + 1 for the
one-sided form) reaches it, which is 36 cycles after its basepoint sample for
the usual form, as in the matched delay, and 20 cycles for the one-sided form.
When two interpolants have the same newest sample (two from one basepoint in
the same form, or with K = 0 a usual interpolant followed by a one-sided one),
the first leaves one cycle earlier, so both are in the FFE buffer when a pre
and a fin fall in one cycle.
The pre and fin strobes keep the schedule of "Symbol schedule and bank
window" whatever the forms and slips.

The cubic is exact only at M = 0. At other fractions it attenuates and delays
the band above a quarter of the sample rate by an amount that depends on mu,
and a T/2 FFE relies on that band. A fixed FFE bank therefore equalizes well
only near the fraction at which it was trained. On long-line channels a bank
trained on ADC samples (mu = 0) can leave an MSE of about 0.3 LU^2 near
mu = 0.4, above the default THR_LOCK_OFF, while a bank trained over the whole
range of mu stays near 0.04 LU^2. Note that mu follows the line. When the ADC
samples fall a fraction f of a sample after the instants a bank was trained
for, the loop settles at mu = 1 - f, and a frequency offset moves mu through
every value once per 1/\|offset\| samples (5,000 samples at 200 ppm). With fixed
FFE coefficients, timing recovery therefore needs a bank trained over the
whole range of mu, or, without a frequency offset, one trained at the fraction
where the loop settles. Otherwise the FFE must track in DATA
(ADAPT_CFG.TRACK).

Loop
^^^^

For every decision the loop takes z_k (the loop value, S24F16), D(k) (the
feedback level of the mode, see "DFE and slicer") and the cursor interpolant
r_k = v(n_k - K) (S16F10), with z, D and r of the symbol before, which are zero
for the first symbol after reset or restart. It forms two Mueller-Muller
detectors, one on the equalized value and one on the cursor interpolant alone:

    tau_k = z_k * D(k-1) - z_{k-1} * D(k)         (S28F16, exact)
    rho_k = r_k * D(k-1) - r_{k-1} * D(k)         (S21F10, exact)

With TR_ANCHOR.EN set the loop steers on

    theta_k = tau_k + rnd(rho_k * 2^6, S)          (S29F16, exact)

with S = TR_ANCHOR.SHIFT (rnd(x, 0) = x), and with it clear on
theta_k = tau_k. With
TR_CFG.EN set, the integrator I and the step correction update as

    I     = sat(I + floor(theta_k * 2^16 / 2^KI), +/-I_MAX)
    delta = sat(I + floor(theta_k * 2^16 / 2^KP), +/-2^24)

with the new I in the second line, KP and KI the shifts of the gear of symbol
k (see "Loop gears" below) and I_MAX = 1717987 (400 ppm of a sample per
interpolant, twice the line's tolerance). The clamps are symmetric. With EN
clear, I is kept and delta = I. A held or gated symbol (see "Hold and error
gate" below) updates with theta_k = 0, so I is kept and delta = I. An update in which either clamp changes its
value counts once in CNT_SAT_TR. A late sampling phase gives a negative
theta and shortens the step.

The loop updates once per dec_strobe, in every sequencer state that makes
decisions, whenever EN is set. The NCO can only change interpolants not yet
formed, and the step from interpolant n to n + 1 is taken when sample b(n)
arrives. That step uses the loop after every symbol k with

    b(n_k - K) + K + 4 <= b(n)

and no later symbol. The loop needs nothing else from the equalizer.

Reset and restart clear I, delta, the detector history (z, D and r), the gear
state and the slip history (there is no previous slip). A write of TR_CFG,
TR_GEAR or TR_ANCHOR applies to every update whose dec_strobe comes after its
access phase. An update whose dec_strobe is in the access phase or up to two
cycles before it may use the old or the new value of each field. MU0 is taken
in the last cycle of restart. TR_STATUS reads I.

A slip counts once in CNT_SLIP, in the cycle its interpolant leaves the
interpolator. A slip never moves the latency, because tap j of symbol k is
interpolant n_k - j by number and the schedule is anchored to the cursor
basepoint.

Hold and error gate
^^^^^^^^^^^^^^^^^^^

On a long line the eye stays closed through BLIND, and at +/-200 ppm it opens
only in TRAIN. Until then the detector output is mostly noise from wrong
decisions and residual ISI, and a loop that follows it drives the integrator to
the I_MAX clamp and the cursor phase off the line's pulse. The loop therefore
waits until the MSE shows an open eye, and then skips the symbols whose
decisions are probably wrong.

* Hold. With TR_ANCHOR.HOLD = H not zero, every symbol before the release is
  held. The release is the first symbol k for which M < 2^H, M being the MSE
  estimator of the sequencer (U24F16) as it stands in the dec_strobe cycle of
  symbol k, which is M after decision k - 1 (or the value a rollback reloaded).
  With H = 0 the release is the first symbol after reset or restart. The
  release is decided for every symbol whatever TR_CFG.EN is, and it is never
  undone before restart.
* Error gate. With TR_ANCHOR.GATE = G not zero, symbol k is gated when
  \|z_k - D(k) * 2^16\| > G * 2^8, with z_k in its S24F16 units and G a U12F8
  magnitude in LU. With G = 0 no symbol is gated.

Held and gated symbols still advance the detector history (z, D and r), so the
first update after a hold or a gated symbol uses the values of the symbol just
before it. Both decisions use only the values of symbol k and M, and they are
taken in the same cycle as the detectors, so the timing of the update does not
change. HOLD and GATE are taken like the other loop fields (see "Loop").

The threshold is a power of two, so the compare needs no adder. We use
H = 18 (4.0 LU^2) and G = 0x080 (0.5 LU, a quarter of the PAM-8 level
spacing), see "Start-up with timing recovery".

Loop gears
^^^^^^^^^^

The loop has an acquisition gear (TR_GEAR.KP and TR_GEAR.KI) and a tracking
gear (TR_CFG.KP and TR_CFG.KI). With TR_GEAR.EN clear every update uses the
tracking gear. With it set, the updates after reset or restart use the
acquisition gear until the acquisition ends, and the tracking gear from then
on until the next restart. The acquisition ends with the first symbol k for
which

* TR_GEAR.LEN = 0 and the sequencer state in the dec_strobe cycle of symbol k
  is TRAIN, DATA or FAIL, or
* TR_GEAR.LEN is not zero, symbol k is not before the release (see "Hold and
  error gate") and c_k >= 64 * LEN, where c_k is the number of dec_strobes
  from that of the release up to but not including that of symbol k.

With TR_ANCHOR.HOLD = 0 the release is the first symbol, so c_k counts the
dec_strobes since reset or restart.

The update of symbol k itself already uses the tracking gear. The state in the
dec_strobe cycle of symbol k is the state after decision k - 1, the one that
set the mode of symbol k, so with LEN = 0 the first TRAIN symbol is the first
tracking update. The end of the acquisition is decided for every symbol,
whatever TR_CFG.EN and TR_GEAR.EN are, and is never undone before restart.
Software therefore writes no loop register at a state change.

The acquisition gear takes up the far end's frequency while the equalizer is
still opening the eye. Its KI sets how fast the integrator follows a standing
detector output. A phase error that the proportional path holds at a frequency
offset f (in samples per interpolant) leaves a mean theta of f * 2^KP, which
moves the integrator towards f with a time constant of 2^(KI - KP) decisions.
The equalizer removes that standing output as it adapts, so the integrator has
to get there first. The tracking gear then keeps the phase noise and the
integrator noise low.

Anchor
^^^^^^

Adaptation removes both terms of tau_k at any sampling phase. The DFE tap b1
cancels the postcursor that z_k D(k-1) measures, and the FFE cancels the
precursor that z_{k-1} D(k) measures. A T/2 FFE also shifts its response by a
fraction of a sample with the taps next to the cursor, and it does so in the
excess band, where the line leaves almost no signal, whether c_K is held or
not. Once the equalizer has converged, tau_k has zero mean at every phase, the
loop random-walks on detector noise and the FFE follows it towards one end of
its span. A held c_K or a held b1 does not change this.

rho_k is the same detector on a fixed reference path, the cursor interpolant
with a tap weight of one, so it does not depend on the equalizer. Its mean is
proportional to h(T) - h(-T) of the line's own response around the cursor
interpolant, which changes sign near the peak of the line's pulse. Added with a small gain it anchors the phase to the line over the
long term, while tau_k keeps the fast response. At equilibrium the mean of
theta is zero, adaptation keeps the mean of tau near zero, and the phase sits
where rho has zero mean. The FFE, c_K included, the whole DFE, the tail gains
and the poles can then all adapt (see "Groups" in "Adaptation").

The gain 2^-S must stay well below that of tau. The anchor pulls the phase
away from where the current equalizer puts the zero of tau, and the phase
follows only as fast as the equalizer adapts to it. An anchor that is too
strong winds the integrator up against that lag. In the float64 timing model
(make float_timing, ch04 at +200 ppm and 26 dB, 150,000 symbols, the loop
registers of "Start-up with timing recovery") S = 2 and S = 6 kept the
integrator within 7 ppm of the offset after TRAIN, while S = 0 left it 25 to
56 ppm off.

We considered a centroid of the FFE taps, sum over j of (j - K) c_j^2, as the
anchor and dropped it. A cold start keeps, in the excess band, the response of
its start bank, because there is no signal there to adapt it, and that part
dominates the sum. In the float64 model (ch04 at 26 dB) an FFE adapted from
the cold-start bank at fixed sampling phases from 0 to 1.5 samples had
centroids between 8.329 and 9.040 taps, in no order of the phase.

Start-up with timing recovery
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

A cold start of a build with TR_ENABLE = 1 programs the registers of the cold
start (see "Start-up" in "Adaptation") and the three below, during restart.
The FFE therefore starts from the cold-start bank (0.375, 0.75 and 0.375 at
taps K - 1, K and K + 1) and the DFE from zero. Nothing is written after
restart is released, and no tap is held.

.. list-table::
   :header-rows: 1

   * - register
     - value
     - setting
   * - TR_CFG
     - 0x0001_190C
     - tracking KP 12, KI 25, loop on, MU0 0
   * - TR_GEAR
     - 0x0401_130A
     - acquisition KP 10, KI 19, gears on, 4,096 decisions from the release
   * - TR_ANCHOR
     - 0x0801_1204
     - anchor on, S = 4, HOLD 18 (4.0 LU^2), GATE 0x080 (0.5 LU)

The loop is held until the MSE falls below 4.0 LU^2. On ch04 that happens in
BLIND, about 600 decisions after AGC, and on the long lines in BLIND at 0 ppm
or early in TRAIN at +/-200 ppm. The acquisition gear then takes up the
offset for 4,096 decisions, and the tracking gear holds it. The error gate
keeps decisions that are probably wrong out of both paths, which matters in
DATA, where a wrong PAM-8 decision turns the detector output around.

The float64 timing model (make float_timing) runs this start-up from a
far-end phase of 0.45 sample, with AGC for 2,048 decisions, BLIND and SYNC for
6,000, TRAIN for 65,536 and DATA after that, 100,000 decisions in all. Every
tap, gain and pole adapts from the cold-start bank, with the FFE and DFE gear
tables of the cold start. The tail steps are normalised by the running power
of each section. The model leaves out the transformer high-pass and the echo.
Each line runs near the noise level of the convergence requirement, the input
SNR at which the model with the loop off reaches about 24 dB. With the loop off
at 0 ppm the MSE over the last 1,000 decisions is 0.054 on ch04 at 26 dB and
0.062 to 0.075 on ch17, ch22 and ch33 at 33 dB (25.9 to 24.5 dB).

.. list-table::
   :header-rows: 1

   * - line, input SNR
     - offset (ppm)
     - release (decision)
     - within 20 ppm from decision
     - integrator over decisions 50,000 to 100,000 (ppm)
     - MSE at the end of TRAIN
     - MSE over the last 10,000 decisions
     - span of the cursor phase after TRAIN (symbol)
   * - ch04, 26 dB
     - -200
     - 2,663
     - 17,453
     - -206.6 to -194.6
     - 0.081
     - 0.090
     - 0.073
   * - ch04, 26 dB
     - 0
     - 2,654
     - 6,677
     - -2.4 to 1.3
     - 0.086
     - 0.066
     - 0.022
   * - ch04, 26 dB
     - +200
     - 2,543
     - 19,946
     - 193.9 to 206.6
     - 0.082
     - 0.095
     - 0.084
   * - ch17, 33 dB
     - -200
     - 9,072
     - never
     - 392.5 to 400.0
     - 36.3
     - 0.335
     - 16.1
   * - ch17, 33 dB
     - 0
     - 5,103
     - never
     - 384.3 to 400.0
     - 35.5
     - 0.337
     - 10.3
   * - ch17, 33 dB
     - +200
     - 8,988
     - 13,015
     - 190.9 to 201.1
     - 0.181
     - 0.111
     - 0.030
   * - ch22, 33 dB
     - -200
     - 9,262
     - never
     - 394.8 to 400.0
     - 35.1
     - 0.331
     - 16.2
   * - ch22, 33 dB
     - 0
     - 5,092
     - never
     - 389.6 to 400.0
     - 35.2
     - 0.338
     - 10.7
   * - ch22, 33 dB
     - +200
     - 5,125
     - never
     - 316.6 to 400.0
     - 36.6
     - 0.412
     - 3.58
   * - ch33, 33 dB
     - -200
     - 9,262
     - never
     - 392.2 to 400.0
     - 35.1
     - 0.329
     - 15.9
   * - ch33, 33 dB
     - 0
     - 5,126
     - never
     - 389.3 to 400.0
     - 35.2
     - 0.332
     - 10.9
   * - ch33, 33 dB
     - +200
     - 9,016
     - 13,099
     - 190.6 to 201.4
     - 0.180
     - 0.112
     - 0.032

On ch04 the settling and the spread improve on the former loop settings
(acquisition KP 10, KI 17 through SYNC, tracking KP 10, KI 23, no hold and no
gate), which took up to 95,546 decisions to come within 20 ppm at 26 dB and
spread the integrator by up to 26 ppm over the second half. The MSE over the
last 10,000 decisions is lower at +/-200 ppm (0.090 and 0.095 against 0.096
and 0.098) and higher at 0 ppm (0.066 against 0.056).

The integrator of ch04 settles within 20 ppm of the far end's offset by
decision 20,000 at every offset and then stays within 7 ppm of it. We keep
20 ppm as the tolerance of the tests, at the noise level above, and a test of
the integrator runs at least 30,000 decisions after the release.

The long lines are not solved. At 0 ppm the hold releases in BLIND, about
5,100 decisions after restart, while the MSE is still near 3 LU^2, and at
-200 ppm it releases early in TRAIN. In both cases the integrator runs to the
I_MAX clamp within about 3,000 decisions, the cursor phase walks off by more
than a symbol, TRAIN loses its reference alignment and the MSE rises to about
35 LU^2. At -200 ppm the integrator runs towards +400 ppm, against the offset,
in every setting we tried, with and without the anchor, and we have not found
the cause. Only +200 ppm settles on these lines.

The best figures we found for the long lines come with HOLD = 16 (1.0 LU^2)
and an acquisition gear of KP 12 and KI 21. ch17, ch22 and ch33 at 0 ppm then
swing to about -200 ppm near decision 20,000 and return to within 8 ppm by
decision 60,000, and +200 ppm settles, but -200 ppm still runs to the clamp
and ch04 at +200 ppm, released only in TRAIN, runs to the clamp as well. The
shipped HOLD of 18 keeps ch04 right, because its eye opens in BLIND only
while the loop follows the offset.

The anchor leaves no standing frequency error, because a frequency error needs
a phase error that grows, and rho_k opposes it. A top-level run with
everything adapting must keep the FFE centroid (sum of j c_j^2 over sum of
c_j^2) within 0.5 tap of its value at the end of TRAIN. A long run on ch04 at
+200 ppm and 26 dB over 300,000 symbols (120 slips) kept the cursor phase
between -2.867 and -2.760 symbol and the centroid between 8.588 and 8.748
taps from the end of TRAIN on, with the integrator between 194.3 and
205.4 ppm and a worst MSE of 0.097 over 10,000 symbols.

The former start-up held the integrator (TR_CFG.KI = 31) until SYNC, so only
the proportional path followed the offset, with a standing detector output of
f * 2^KP. The equalizer adapted to that output and took the phase error into
its taps, and the phase settled on one side of the line's pulse for one sign
of the offset and on the other side for the other sign. The equalizer does
not work equally well on both sides of an asymmetric long-line pulse, so the
MSE, the lock time and the progress of the integrator differed with the sign.
On 0_1_1 the link locked at decision 451 at -200 ppm and at about decision
1,300 at +200 ppm (tr_acquire_slow and tr_acquire_fast). The loop arithmetic
is not the cause. Its rounding toward minus infinity biases I by at most half
an LSB per update (about 10^-4 ppm), both clamps are symmetric and are not
reached, and the two slip paths lose at most one step of phase, only within 64
interpolants of a slip.


FFE
~~~

With v_n the interpolant n (S16F10, zero for n < 0), c_j the datapath
coefficient of tap j and M the FFE_MASK register (bit j enables tap j):

    P_j = floor(v_{n_k - j} * c_j / 2^9)          (S25F16, zero if M[j] = 0)
    y_k = sat(sum_{j=0..31} P_j, 24)              (S24F16)

The FFE uses four multipliers. Taps 1 to 31 are summed in the bank window, and
only tap 0 and the final sum follow fin.

DFE and slicer
~~~~~~~~~~~~~~

Let D(i) be the feedback level of symbol i (0 for a symbol that was not
computed), b_j the datapath DFE coefficients, N the DFE_MASK register (bit j - 1
enables tap j) and T_k the tail sum below.

    q_k = sat(sum_{j=2..16, N[j-1]} 2 * b_j * D(k - j) + T_k, 24)
    z_k = sat(y_k - q_k - 2 * b_1 * D(k - 1), 24)          (b_1 term only if N[0])

The PAM-8 decision is d8 = min(7, max(0, floor((z_k + 8 * 2^16) / 2^17))). The
two-level decision is d2 = 6 if z_k >= 0, else 1. With the reference mode of
symbol k (see "Sequencer"):

.. list-table::
   :header-rows: 1

   * - mode
     - dec_symbol
     - feedback level D(k)
     - reference r_k
   * - BLIND
     - d2
     - L(d2)
     - L(d2)
   * - TRAIN
     - d2
     - L(PRBS symbol)
     - L(PRBS symbol)
   * - DATA
     - d8
     - L(d8)
     - L(d8)

The error and the port values are

    e_k      = sat(z_k - r_k * 2^16, 24)                   (S24F16)
    dec_soft = sat(rnd(z_k, 8), 12)
    dec_error = sat(rnd(e_k, 8), 12)

The 12-bit port values clamp without counting. The mode of symbol k is the one
the sequencer has set after processing symbol k - 1.

Tail sections
~~~~~~~~~~~~~

Each section has a start count N in 1..16 (TAIL_CFG) and an enable, and the
biquad has an input shift B in 0..15 (TAIL_CFG.BQ_SHIFT). Once per symbol, with
X = D(k - N - 1):

    first order:  s[k] = sat(rnd(p * s[k-1], 22) + X * 2^16, 32)
                  o[k] = rnd(g * s[k], 17)                  (F16)
    biquad:       s[k] = sat(rnd(-a1 * s[k-1] - a2 * s[k-2], 22) + X * 2^(16 - B), 32)
                  o[k] = rnd(g * s[k], 17 - B)              (F16)
    T_k = sum of o[k] over enabled sections (exact)

p, a1 and a2 are the stored words (S24F22) and g the datapath gain (S18F17).
The sum -a1 * s[k-1] - a2 * s[k-2] is formed exactly and rounded once. A
disabled section has state 0 and output 0, so a section that is enabled at a
boundary starts from state 0. Poles, gains, enables, start counts and B are
those of symbol k's window. Restart and reset clear the states.

The biquad state is S32F(16 - B). A repeated root r close to one gives the
biquad a gain of about 1 / (1 - r)^2 at low frequencies and its sensitivity
alpha (see "Adaptation") a far larger one, so with B = 0 alpha saturates near
merged roots well inside the default rmax. Each step of B doubles the range of
the state and of alpha and halves their resolution, while the output and the
gradient factors keep their scale. B is not applied to the stored states, so
it should only be changed while the biquad is disabled.

Because N >= 1, the input of symbol k is a decision of symbol k - 2 or older,
which is known when the window of symbol k opens. Every section sustains a
16-cycle symbol spacing, and T_k enters the feedback sum q_k at fin.

A state update that saturates counts in CNT_SAT_TAIL, once per symbol for all
sections together, in the last cycle of the symbol's window. Each section counts the symbols in a row in which its state
saturated. When the count of a section reaches TAIL_CFG.SAT_LIMIT in symbol k
(a limit of 0 disables this watch), the section is cleared: o[k] still uses the
saturated s[k], but the state kept for symbol k + 1 is 0 (both stored states of
the biquad), symbol k + 1 computes the section's sensitivities from zero (see
"Adaptation") and its count restarts. With
STATUS.SNAP_VALID set, the same event arms a rollback that lands at boundary
k + 1. Without it the section is only cleared. The other sections keep their
states.

Adaptation
~~~~~~~~~~

The adaptation engine (pk_adapt) trains the FFE and DFE taps, the tail gains
and the poles by LMS on the error of each decision. The update of symbol k is
computed from that symbol's own data, added to bank A as it stands after
boundary k + 1 and written into the pending bank P, which the monitor tests
and makes active at boundary k + 2 (see "Proposals"). An update therefore
lands exactly two boundaries after the symbol that caused it, and every symbol
is computed with one bank.

For symbol k let e be its port error dec_error (S12F8), v_j the interpolant
n_k - j (S16F10, the window symbol k was computed with), D_j = D(k - j) for
j = 1..16 (the feedback levels symbol k used), s_i the state s[k] of tail
section i (in its own format, the value used in o[k]) and g, p, a1, a2 the
gains and poles of symbol k's window. W is a word of A after boundary k + 1 and sh the step
shift of its group (see "Gears"). The updates are:

    FFE tap j:   W = sat(W - rnd(e * v_j * 2^3, sh), 24)
    DFE tap j:   W = sat(W + rnd(e * D_j * 2^14, sh), 24)
    gain i:      W = sat(W + rnd(e * s_i * 2^B_i, sh + 1), 24)

with B_i = 0 for the first-order sections and B_i = B of symbol k's window for
the biquad, so that the step of the FFE and gain groups is 2^-sh in the units
of their coefficients and that of the DFE group is 2^(1 - sh).

Poles follow the gradient through sensitivities, which are computed
for every symbol whether or not an update is made. For the first-order
sections (i = 1, 2) and the biquad:

    sigma_i[k] = sat(floor(s_i[k-1] / 2^4) + rnd(p_i * sigma_i[k-1], 22), 32)
    alpha[k]   = sat(rnd(-a1 * alpha[k-1] - a2 * alpha[k-2], 22) - floor(s_b[k-1] / 2^4), 32)

with the biquad state s_b in its own format, so alpha is S32F(12 - B) and
sigma_i is S32F12.

Here s[k-1] is the state kept for symbol k, and after a clear of the section in
symbol k - 1 the recursion starts from sigma_i[k-1] = 0 (alpha[k-1] =
alpha[k-2] = 0 for the biquad) as well. alpha[k] is
the sensitivity of s[k] to a1 and alpha[k-1] the one to a2. Because the
recursion runs on a1 and a2 themselves, it stays finite and exact when the
biquad roots merge into a repeated root. A disabled section has zero
sensitivities. The gradient factors (S32F12, whatever B) are

    h_1 = sat(rnd(g1 * sigma_1[k], 17), 32)      h_2 = sat(rnd(g2 * sigma_2[k], 17), 32)
    h_a1 = sat(rnd(gb * alpha[k], 17 - B), 32)   h_a2 = sat(rnd(gb * alpha[k-1], 17 - B), 32)

B being that of symbol k's window.

The engine keeps every pole at 8 more fraction bits than the bank, as
E = W * 2^8 + x with x in 0..255 (S32F30). The update of a pole with factor h is

    E = sat(W * 2^8 + x + rnd(e * h * 2^10, sh), 32)

and the proposed word is floor(E / 2^8), with x = E mod 2^8 kept aside. After a
boundary at which A takes the proposed poles, as proposed or projected, each
pole's x is that of the proposal, except that a pole whose word the projection
changed gets x = 0. The other
poles keep their sub-LSB steps while one rides the boundary. After a boundary
at which a rollback, a commit or an rmax change lands, x is zero. Otherwise x
is kept. Restart and reset clear x.

Groups
^^^^^^

The groups updated by symbol k depend on the sequencer state that set the mode
of symbol k:

.. list-table::
   :header-rows: 1

   * - state
     - groups updated
   * - IDLE, AGC, FAIL
     - none
   * - BLIND, SYNC
     - FFE and DFE, only when ADAPT_CFG.BLIND is set, and the FFE alone when ADAPT_CFG.DFE_HOLD is also set
   * - TRAIN
     - FFE and DFE, gains once t >= 64 * ADAPT_CFG.GAIN_START, poles once t >= 64 * ADAPT_CFG.POLE_START, where t is the number of decisions made in TRAIN before symbol k
   * - DATA
     - FFE, DFE, gains and poles, only when ADAPT_CFG.TRACK is set

A group is updated only when its enable in ADAPT_CFG and CTRL.ADAPT_EN are
set. FFE and DFE taps masked off in symbol k's window and the gain and poles of
a section disabled in symbol k's window are not updated.

With TR_ENABLE = 1 and TR_ANCHOR.EN clear, the cursor tap c_K and the DFE tap
b1 are not updated, whatever ADAPT_CFG and the window masks say, and their bank
words stay as software wrote them. With TR_ANCHOR.EN set they adapt like every
other tap, because the anchor of the timing loop and not these taps holds the
sampling phase (see "Anchor" in the timing recovery section). The update of
symbol k takes TR_ANCHOR.EN as it stands in the dec_strobe cycle of symbol k.

A symbol for which at least one word is updated makes a proposal. A symbol
makes none when no group is updated and in these cases:

* Freeze: when FREEZE.THR is not zero and \|e\| > FREEZE.THR, symbol k and the
  FREEZE.HOLD decisions after it make no proposal. A later error above the
  threshold starts the hold again.
* Slip: when the window of symbol k + 2 opens 16 cycles after the window of
  symbol k + 1, which happens only at a basepoint slip, the update of symbol k
  is skipped, because the boundaries are too close for the test of its poles.
* Rollback: a rollback that lands at boundary j drops the updates of symbols
  j - 1 and j, which were computed under the bank it replaced, and symbol
  j + 1 computes its sensitivities from sigma_i[j] = alpha[j] = alpha[j-1] = 0.

The update of symbol k uses CTRL.ADAPT_EN, ADAPT_CFG, the gear tables, GEAR_LEN
and FREEZE as they stand in the dec_strobe cycle of symbol k. Every proposal is
a whole bank: the words that are not updated are those of A after boundary
k + 1. A word that saturates, and a sensitivity or gradient
factor that saturates, counts once per symbol in CNT_SAT_ADAPT. The count of
symbol k and the EVENT.SAT it sets are made in the 15th cycle after boundary
k + 1, once every word of the proposal is known, which is still before
boundary k + 2 at 16-cycle spacing. A restart in or before that cycle drops
the count.

Gears
^^^^^

The step shifts come from the gear tables GEAR_FFE, GEAR_DFE, GEAR_GAIN and
GEAR_POLE, each with a 5-bit shift per gear. Let c be the number of decisions
made since restart in BLIND, SYNC, TRAIN and DATA before symbol k, and
L0, L1, L2 the lengths of GEAR_LEN. Symbol k uses gear 0 while c < 64 L0,
gear 1 while c < 64 (L0 + L1), gear 2 while c < 64 (L0 + L1 + L2) and gear 3
after that. A length of zero skips its gear.

With ADAPT_CFG.GEAR_TRAIN set, c counts only the decisions made in TRAIN and
DATA. BLIND and SYNC then run in the gear of c = 0, and TRAIN starts in it
however long the blind start took.

Start-up
^^^^^^^^

Software programs the configuration and an initial bank by a commit during
restart, then clears CTRL.RESTART. The AGC sets the level, BLIND adapts the
equalizer on two-level decisions while the far end sends its two-level PRBS,
SYNC locks the PRBS generator, TRAIN adds the tail gains and then the poles at
their start counts, and the sequencer hands over to PAM-8 decisions when the
MSE falls below THR_HANDOVER. With ADAPT_CFG.TRACK set the engine keeps
tracking in DATA.

A warm start loads a bank saved from an earlier link, together with its AGC
gain. A cold start is the default. It loads three FFE taps around the cursor,
0.375, 0.75 and 0.375 at taps K - 1, K and K + 1, every other FFE and DFE word
zero, and keeps the reset AGC gain. CURSOR must then lie in 1 to 30.

From the start bank on a long line the two-level eye is closed. On the worst
channel of our set a quarter of the raw decisions are wrong, and a DFE that
adapts on them feeds its own errors back until it locks into a
self-sustaining error sequence. A cold start therefore differs from a warm one
in these points:

* ADAPT_CFG.DFE_HOLD keeps the DFE at zero in BLIND and SYNC, so decision
  errors cannot propagate, and the FFE alone opens the eye as a linear
  equalizer.
* The AGC settles within the AGC state, with a fast gear 0 that lasts the
  whole state. A gain that is still rising in BLIND changes the eye under the
  blind equalizer.
* AGC_TARGET is set above the two-level amplitude, so the blind equalizer
  starts with too much gain and the decision-directed error pulls the gain
  down while it shapes the response. Started at or below the amplitude it
  stalls in a partly open eye.
* The FFE step of gear 0 is small, because a fast blind step lets the FFE
  settle on a wrong solution, often the inverted one. Gear 0 lasts only 64
  decisions of TRAIN.
* The start bank is a low-pass at T/2. The FFE sees only noise above the
  signal band (about half of its 32 dimensions), so LMS removes the gain of
  the start bank there with a time constant of 2^sh / (sigma^2 G^2) decisions
  (sigma the noise at the ADC, G the AGC gain), which on the worst channel is
  over 10^6 decisions in gear 3. A single tap has a flat response, so about
  half of its energy lies there and stays for the whole run. The gain of 1.5
  at DC keeps enough gain at the upper band edge for BLIND on lines with a
  moderate loss. With a gain of one, BLIND on one channel of our set did not
  reach THR_BLIND within its budget.
* The PRBS synchronization tolerates decision errors and an inverted
  equalizer (see "PRBS synchronization"), so SYNC can start before the eye is
  fully open.
* ADAPT_CFG.GEAR_TRAIN starts the gear count at TRAIN, so the training steps do
  not depend on the length of the blind start.
* Gears 1 and 2 last 65,536 decisions together, as long as the longest
  TRAIN_CFG.MIN, with an FFE step of 2^-13 and DFE steps sixteen times those
  of the same warm gears. BLIND leaves the FFE as a linear equalizer that
  cancels the post-cursor ISI itself, and TRAIN has to move that work to the
  DFE along a direction in which the error surface is nearly flat. The FFE
  step is close to the stability limit at the cold AGC gain, where the FFE
  input power is about eight times that of a warm start. DATA runs in gear 3,
  with steps about four times those of a warm start, the FFE step taken at
  that gain.
* MSE_CFG.SHIFT is 8, so lock follows the MSE over about 256 decisions, and
  THR_LOCK_OFF is 0x6000 (17.5 dB). Over 64 decisions a burst of DFE decision
  errors lifts M above the warm THR_LOCK_OFF of 0x4000 several times per
  100,000 symbols even when the equalizer has converged to 24 dB. Over 256
  decisions a burst of about ten errors still adds 0.15 to M.
* FREEZE.THR is zero, because nearly every error of the blind start and of the
  first symbols after an inverted synchronization lies above any useful
  threshold.

The far end must send the PRBS until the receiver has handed over, so the
agreed training length must cover BLIND, SYNC and the whole of TRAIN_CFG.MIN.
A hand-over that falls after the far end has changed to data never comes,
because the MSE of TRAIN then stays near 25 and the link waits in TRAIN
until its budget runs out. BLIND and SYNC take about 9,300 symbols on the
worst channel and up to about 28,600 symbols on our set (ch12), so the cold
runs send 100,000 symbols of PRBS.

The cold start programs these registers. The others keep the values of a warm
start. Builds with timing recovery also program the loop registers of "Start-up
with timing recovery".

.. list-table::
   :header-rows: 1

   * - register
     - value
     - setting
   * - AGC_TARGET
     - 0x1800
     - mean abs(u) of 6.0
   * - AGC_GEAR
     - 0x0100_0207
     - SH0 7 for 4,096 samples, then SH1 16
   * - AGC_LEN
     - 0x800
     - 2,048 decisions in AGC
   * - MSE_CFG
     - 0x8
     - m = 8
   * - THR_LOCK_OFF
     - 0x6000
     - 0.375, 17.5 dB
   * - TRAIN_CFG
     - 0x40FF_FFFF
     - MIN 65,535, VERIFY 255, MISMATCH 64
   * - ADAPT_CFG
     - 0x0020_08FF
     - every group, BLIND, TRACK, DFE_HOLD, GEAR_TRAIN, tail gains after 512
       and poles after 2,048 decisions of TRAIN
   * - GEAR_FFE
     - 0x0008_35AE
     - shifts 14, 13, 13, 16
   * - GEAR_DFE
     - 0x0007_B16E
     - shifts 14, 11, 12, 15
   * - GEAR_LEN
     - 0x3C01_0001
     - L0 1, L1 64, L2 960
   * - FREEZE
     - 0x0008_0000
     - THR 0, HOLD 8
   * - AGC_GAIN
     - 0x100
     - reset value, a gain of one
   * - bank words 0 to 47
     - 0x0C_0000, 0x18_0000 and 0x0C_0000 at K - 1, K and K + 1, else 0
     - FFE taps 0.375, 0.75, 0.375 around CURSOR

Sequencer
---------

States
~~~~~~

.. list-table::
   :header-rows: 1

   * - state
     - code
     - mode
     - leaves when
   * - IDLE
     - 0
     - BLIND
     - restart is released (to AGC)
   * - AGC
     - 1
     - BLIND
     - AGC_LEN symbols have been decided (to BLIND)
   * - BLIND
     - 2
     - BLIND
     - at least 4 * 2^m symbols in BLIND and M < THR_BLIND (to SYNC)
   * - SYNC
     - 3
     - BLIND
     - the PRBS generator has been seeded and verified (to TRAIN)
   * - TRAIN
     - 4
     - TRAIN
     - at least TRAIN_CFG.MIN symbols in TRAIN and M < THR_HANDOVER (to DATA)
   * - DATA
     - 5
     - DATA
     - never, except by restart
   * - FAIL
     - 6
     - BLIND
     - restart

Transitions are evaluated once per decision, on the MSE that includes that
decision's error, and the new state and mode apply from the next symbol. The
symbol counts count decisions in the state.

PRBS synchronization
~~~~~~~~~~~~~~~~~~~~

The training sequence is b[i] = b[i-14] xor b[i-15] (x^15 + x^14 + 1), sent as
d = 6 for a one and d = 1 for a zero. In SYNC the sequencer takes one bit from
each decision, 1 for d2 = 6 and 0 for d2 = 1, or the inverse while the seed
polarity is inverted. It shifts the bits of 15 consecutive decisions into its
generator as the seed. After the seed the generator runs on its own. For each
following decision it produces its next bit, shifts it in and compares it
with the decision bit. With V = TRAIN_CFG.VERIFY and T = TRAIN_CFG.MISMATCH,
after each decision:

* a seed of fifteen zeros is dropped, because it is the fixed point of the
  generator;
* a seed is dropped as soon as more than T of its predictions have failed;
* otherwise the synchronization is done with prediction V, or with the last
  seed decision when V = 0.

A dropped seed inverts the polarity for the next one, and seeding starts again
with the next decision. The first seed after entry to SYNC is not inverted.
With T = 0 a seed needs V correct predictions in a row.

The inverted polarity serves a far-end signal that the blind start has
equalized upside down. Its inverted bits are the true sequence, so the
generator holds the true sequence either way, and TRAIN trains the equalizer
towards the true polarity. A receiver whose decisions are stuck at one level
drops every seed, as a zero seed in one polarity and on its predictions in the
other, and stays in SYNC until its budget runs out.

In TRAIN the reference symbol of each symbol is the next bit of the
generator, which advances once per decision.

A wrong seed fails about half of its predictions, so it is dropped after about
2 (T + 1) of them. A right seed on decisions with error rate p fails about p V
of its V predictions. T should lie well between the two, for example V = 255
and T = 64 for error rates up to about 15 %.

T must not be raised to make up for a closed eye. Decisions sliced from a
dispersive line also follow products of delayed symbols, and each such product
is another shift of the same sequence, so a wrong shift can pass with a large
T and TRAIN then trains towards a delay the equalizer cannot reach. In the
float64 model of the worst channel, SYNC on the decisions of a single cursor
tap accepted such a shift with T = 96. BLIND must first bring M below
THR_BLIND.

Budgets and alarm
~~~~~~~~~~~~~~~~~

Each state from AGC to DATA has a budget in ticks of 32 clock cycles, counted
by a prescaler that is cleared on state entry, so a budget runs out even when
no strobe arrives. In DATA the budget counts only until the first lock. A
budget of zero disables that state's budget. When a budget runs out the alarm
cause SEQ_TIMEOUT is set and the sequencer goes to FAIL. With CTRL.AUTO_RESTART
set it instead performs an internal restart (as "Soft restart", for one cycle)
and starts again in AGC.

MSE and SNR
~~~~~~~~~~~

The estimator is a leaky average of the squared port error. With
e = dec_error (S12F8) and m = MSE_CFG.SHIFT (4 to 8):

    M = M + floor((e^2 - M) / 2^m)          (U24F16, e^2 in F16)

M starts at 2^22 - 1 after reset and restart, and is updated after every
decision in every state but IDLE. MSE reads M.

SNR (S16F8, dB) is derived from M with a leading-one position and a table. If
M = 0 it is 32767. Else let l be the position of the leading one of M and f the
four bits below it (zero-filled below bit 0):

    L8  = (l - 16) * 256 + LOG2F[f]
    SNR = 3385 - floor(L8 * 771 / 256)

with LOG2F = 0, 22, 44, 63, 82, 100, 118, 134, 150, 165, 179, 193, 207, 220,
232, 244 (256 log2(1 + f/16), rounded). 3385 is 256 * 10 log10(21), 21 being
the mean power of PAM-8, and 771 is 256 * 10 log10(2).

Lock
~~~~

Lock is asserted only in DATA. It asserts when M < THR_LOCK_ON and releases
when M > THR_LOCK_OFF. Lock is tested from the first decision made in DATA.
The decision that hands over is made in TRAIN.

An expired watchdog clears lock. Lock asserts again at a decision with M <
THR_LOCK_ON whose dec_strobe is no earlier than the cycle before the taken
strobe that ends the expiry.

After a rollback, lock is held low and the MSE cause is blocked for 4 * 2^m
decisions (STATUS.HOLD), with m as it stands at each decision of the hold, so
the reloaded GOOD_MSE has been replaced by new errors before either can act. If
lock has not returned within 2,000 decisions after the rollback, the alarm
cause RELOCK is set. Rollbacks are counted from the last lock, and when the
count reaches ROLLBACK_CFG.LIMIT (non-zero) the cause ROLLBACK_LIMIT is set.

Alarm
~~~~~

ALARM_CAUSE holds the sticky causes, cleared by writing ones. The alarm port is
the OR of ALARM_CAUSE & ALARM_MASK, registered.

.. list-table::
   :header-rows: 1

   * - bit
     - cause
     - set by
   * - 0
     - ADC_STROBE
     - ADC strobe off the grid or missing
   * - 1
     - TX_STROBE
     - transmit strobe off the grid or missing
   * - 2
     - ADC_WDOG
     - ADC watchdog fired
   * - 3
     - TX_WDOG
     - transmit watchdog fired
   * - 4
     - SEQ_TIMEOUT
     - a sequencer budget ran out
   * - 5
     - ROLLBACK
     - a rollback landed
   * - 6
     - ROLLBACK_LIMIT
     - rollbacks without relock reached the limit
   * - 7
     - RELOCK
     - lock not back within 2,000 decisions after a rollback

Resets
------

rst_n
~~~~~

rst_n is asynchronous and active low. Its assertion takes effect at once. Its
deassertion is synchronized and takes effect on the second rising clock edge
after rst_n rises. The last reset cycle is the cycle that ends at that edge.
While the block is in reset:

* pready, pslverr, prdata, dec_strobe, dec_symbol, dec_soft, dec_error, lock
  and alarm are low.
* No ADC strobe, transmit strobe or APB transfer is taken.

Reset clears every register of the block to its reset value, every bank and
echo coefficient to zero and every counter and cause to zero. CTRL resets with RESTART set, so the
datapath stays in restart until software clears it. In the first cycle after
reset ends pready is high unless that cycle is the access phase of a transfer
whose setup phase lay in reset. Such a transfer gets one wait state (see "APB
timing") and then completes with the data and response of a normal access. A
strobe in the first cycle after reset is not taken, because the datapath is in
restart.

Test mode
~~~~~~~~~

While test_mode is high the reset synchronizer is bypassed and rst_n itself
drives every asynchronous reset of the block, so scan controls them directly.
Assertion and deassertion then both take effect at once, and the first rising
edge after rst_n rises is the first edge out of reset. rst_n must not rise
within the recovery time of that edge (the tester sets the timing). test_mode
is low in function and must change only while rst_n is low. With the bypass
the last reset cycle is the cycle that ends at the last rising edge while rst_n
is low, so a setup phase in the cycle in which rst_n rises is decoded. With
test_mode low the block behaves exactly as described in "rst_n".

Soft restart
~~~~~~~~~~~~

CTRL.RESTART holds the datapath and the sequencer in restart while it is set.
The restart clears the strobe grids and watchdogs, the interpolant numbering,
every datapath pipeline, the FFE buffer, the DFE history, the tail states, the
BLW estimate, the AGC power detector, the MSE (to 2^22 - 1), the sequencer
(to IDLE), the PRBS generator, lock, the hold, STATUS.ARMED, the relock and
rollback counts, C and STATUS.SNAP_VALID, the stop of snapshots after a
rollback, and any armed rollback.

It keeps every register of the map, the AGC gain, the banks A, P, S and G (G
invalid), the echo coefficients, the counters and the alarm causes.

While restart lasts, no ADC or transmit strobe is taken, dec_strobe and lock
are low and the APB works as usual. There are no symbols and so no boundaries.
Bank events therefore complete as soon as their own work is done: a commit
resolves at the clock edge that ends cycle t + 8 and a capture at the edge that
ends cycle t + 1 (t being the access phase of the request), and an rmax change
once its projections are done. A request pending when restart begins resolves
by the same rule, counted from its own access phase, or at the edge that ends
the first restart cycle if that time has already passed. Writes of CURSOR are
allowed only while restart is set, and they apply at once. Restart does not
reset the APB slave. A setup phase in a restart cycle, the last one included,
is decoded as usual and needs no wait state.

In the first cycle after restart ends, an ADC strobe is taken and fixes the
grid, and the sequencer is in AGC.

Registers
---------

The APB slave answers with zero wait states, except for the first access
after reset (see "APB timing"). An access is decoded in its setup phase and
completes in its access phase (psel and penable high). PSLVERR is given, with
no state change, for:

* an address that is not mapped (including the echo coefficient window when
  EC_ENABLE = 0);
* a write with pstrb other than 4'b1111;
* a write to a read-only register;
* the cases under "Commit and capture", "rmax change" and "Rollback";
* a write of CURSOR while restart is not set;
* a write of MSE_CFG.SHIFT outside 4 to 8, and a write of RMAX outside its range
  (a write with any bit above bit 21 set is outside it);
* a write of CMD whose value is not exactly 1, 2 or 4;
* a write to the echo coefficient window while an earlier write to it is
  pending (see "Echo canceller").

Reads of write-only bits return zero. Fields not listed read as zero and
ignore writes. No register clears on read, and a read changes no state.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
     - fields
   * - 0x000
     - BUILD
     - RO
     - build
     - [7:0] version 1, [8] EC_ENABLE, [9] TR_ENABLE, [10] BIQUAD_ENABLE, [23:16] LAT
   * - 0x004
     - CTRL
     - RW
     - 0x91
     - [0] RESTART, [1] AUTO_RESTART, [2] AGC_TRACK, [3] AGC_FREEZE, [4] BLW_EN, [5] REJECT_MODE, [6] ADAPT_EN, [7] SNAP_EN
   * - 0x008
     - CMD
     - WO
     - 0
     - [0] COMMIT, [1] CAPTURE, [2] ROLLBACK
   * - 0x00C
     - STATUS
     - RO
     - 0x400
     - [0] LOCK, [1] ALARM, [4:2] SEQ_STATE, [5] COMMIT_PEND, [6] CAPTURE_PEND, [7] ROLLBACK_PEND, [8] SNAP_VALID, [9] RMAX_PEND, [10] RESTART (CTRL.RESTART, an internal restart does not show), [11] HOLD, [12] ARMED
   * - 0x010
     - EVENT
     - RW1C
     - 0
     - [0] COMMIT_DONE, [1] COMMIT_REFUSED, [2] CAPTURE_DONE, [3] ROLLBACK_DONE, [4] RMAX_DONE, [5] SAT
   * - 0x014
     - ALARM_CAUSE
     - RW1C
     - 0
     - [7:0] causes
   * - 0x018
     - ALARM_MASK
     - RW
     - 0xFF
     - [7:0] 1 enables the cause
   * - 0x01C
     - CURSOR
     - RW
     - 0
     - [4:0] K, writable only in restart
   * - 0x020
     - FFE_MASK
     - RW
     - 0xFFFFFFFF
     - bit j enables FFE tap j
   * - 0x024
     - DFE_MASK
     - RW
     - 0xFFFF
     - bit j enables DFE tap j + 1
   * - 0x028
     - TAIL_CFG
     - RW
     - 0
     - [3:0] N1 - 1, [7:4] N2 - 1, [11:8] NB - 1, [15:12] BQ_SHIFT, [16] T1_EN, [17] T2_EN, [18] TB_EN, [31:24] SAT_LIMIT (symbols, 0 disables)
   * - 0x02C
     - RMAX
     - RW
     - 0x3FFC00
     - [21:0] rmax, U22F22
   * - 0x030
     - AGC_TARGET
     - RW
     - 0x800
     - [15:0] target of mean abs(u), U16F10
   * - 0x034
     - AGC_GEAR
     - RW
     - 0x0040_01C8
     - [4:0] SH0, [9:5] SH1, [31:16] LEN0 (units of 16 samples)
   * - 0x038
     - AGC_GAIN
     - RW
     - 0x100
     - [15:0] gain U16F8, reads the gain in use
   * - 0x03C
     - BLW_CFG
     - RW
     - 0x0C0A
     - [4:0] MU, [12:8] LEAK
   * - 0x040
     - BLW_EST
     - RO
     - 0
     - [23:0] w
   * - 0x044
     - MSE_CFG
     - RW
     - 6
     - [3:0] SHIFT m, 4 to 8
   * - 0x048
     - THR_BLIND
     - RW
     - 0x40000
     - [23:0] U24F16
   * - 0x04C
     - THR_HANDOVER
     - RW
     - 0x04000
     - [23:0] U24F16
   * - 0x050
     - THR_LOCK_ON
     - RW
     - 0x02000
     - [23:0] U24F16
   * - 0x054
     - THR_LOCK_OFF
     - RW
     - 0x04000
     - [23:0] U24F16
   * - 0x058
     - THR_ROLLBACK
     - RW
     - 0x08000
     - [23:0] U24F16
   * - 0x05C
     - THR_SNAP
     - RW
     - 0x02000
     - [23:0] U24F16
   * - 0x060
     - SNAP_COUNT
     - RW
     - 0x400
     - [15:0] decisions
   * - 0x064
     - ROLLBACK_CFG
     - RW
     - 4
     - [7:0] LIMIT, rollbacks without relock before the alarm (0 disables)
   * - 0x068
     - AGC_LEN
     - RW
     - 0x400
     - [19:0] decisions in AGC
   * - 0x06C
     - TRAIN_CFG
     - RW
     - 0x0040_0400
     - [15:0] MIN decisions in TRAIN, [23:16] VERIFY predictions, [31:24] MISMATCH (failed predictions tolerated)
   * - 0x070
     - BUDGET_AGC
     - RW
     - 0x2000
     - [23:0] ticks of 32 cycles
   * - 0x074
     - BUDGET_BLIND
     - RW
     - 0x10000
     - [23:0] ticks
   * - 0x078
     - BUDGET_SYNC
     - RW
     - 0x4000
     - [23:0] ticks
   * - 0x07C
     - BUDGET_TRAIN
     - RW
     - 0x40000
     - [23:0] ticks
   * - 0x080
     - BUDGET_DATA
     - RW
     - 0x10000
     - [23:0] ticks
   * - 0x0A0
     - ADAPT_CFG
     - RW
     - 0
     - [0] FFE, [1] DFE, [2] GAIN, [3] POLE group enables, [4] BLIND, [5] TRACK, [6] DFE_HOLD (no DFE update in BLIND and SYNC), [7] GEAR_TRAIN (gear count from TRAIN), [15:8] GAIN_START, [23:16] POLE_START (units of 64 decisions in TRAIN)
   * - 0x0A4 to 0x0B0
     - GEAR_FFE, GEAR_DFE, GEAR_GAIN, GEAR_POLE
     - RW
     - 0
     - four 5-bit step shifts each, [4:0] gear 0 to [19:15] gear 3
   * - 0x0B4
     - GEAR_LEN
     - RW
     - 0
     - [9:0], [19:10], [29:20] gear lengths in units of 64 decisions
   * - 0x0B8
     - FREEZE
     - RW
     - 0
     - [11:0] THR (S12F8 magnitude, 0 disables), [27:16] HOLD decisions
   * - 0x0BC
     - EC_CFG
     - RW
     - 0
     - [0] ADAPT_EN, [1] FREEZE, [7:4] SH0, [11:8] SH1, [15:12] SH2 (step \|t\| * 2^-(SH + 8)), [23:16] LEN0, [31:24] LEN1 (gear lengths in units of 1024 updated samples)
   * - 0x0C0
     - TR_CFG
     - RW
     - 0
     - [4:0] KP, [12:8] KI (tracking shifts), [16] EN (loop on), [31:24] MU0 (phase after restart, U8F8)
   * - 0x0C4
     - TR_STATUS
     - RO
     - 0
     - [31:0] loop integrator I, two's complement, 2^-32 sample per interpolant (about 4295 per ppm), 0 when TR_ENABLE = 0
   * - 0x0C8
     - TR_GEAR
     - RW
     - 0
     - [4:0] KP, [12:8] KI (acquisition shifts), [16] EN (acquisition gear on), [31:20] LEN (acquisition length from the release in units of 64 decisions, 0 for through SYNC)
   * - 0x0CC
     - TR_ANCHOR
     - RW
     - 0
     - [4:0] SHIFT (reference detector gain 2^-SHIFT), [12:8] HOLD (loop held until M < 2^HOLD, 0 for no hold), [16] EN (anchor on, and c_K and b1 adapt), [31:20] GATE (error gate, U12F8 magnitude, 0 for no gate)
   * - 0x0D0
     - EC_ERR
     - RW
     - 0
     - [2:0] STATE (sequencer state code from which decisions count towards the switch, 0, 6 and 7 keep the residual source), [15:8] AFTER (decisions before the switch, units of 64)
   * - 0x0D4
     - EC_ERR_GEAR
     - RW
     - 0
     - gears of the symbol-error source: [7:4] SH0, [11:8] SH1, [15:12] SH2 (step 2^-(SH + 8)), [23:16] LEN0, [31:24] LEN1 (gear lengths in units of 1024 updated samples)
   * - 0x100
     - MSE
     - RO
     - 0x3FFFFF
     - [23:0] M
   * - 0x104
     - SNR
     - RO
     - 0xFB4C
     - [15:0] S16F8 dB
   * - 0x108
     - GOOD_MSE
     - RO
     - 0x3FFFFF
     - [23:0] MSE saved with G
   * - 0x140 to 0x17C
     - CNT_*
     - RO, write clears
     - 0
     - 16 counters of 16 bits, saturating at 0xFFFF
   * - 0x200 to 0x2D8
     - SHADOW
     - RW
     - 0
     - bank word i at 0x200 + 4 i, [23:0], read sign-extended to 32 bits
   * - 0x400 to 0x6FC
     - EC_COEF
     - RW
     - 0
     - echo coefficient h[p][j] at 0x400 + 4 (96 p + j), [23:0], read sign-extended to 32 bits, EC_ENABLE = 1 only

Status values follow their events within 8 cycles: MSE, SNR, GOOD_MSE,
BLW_EST, AGC_GAIN, the counters, the alarm causes, the EVENT bits and the
STATUS bits other than the pending and restart bits. The lock and alarm ports
follow within the same 8 cycles. SNR is always the function of the current MSE,
so it reads 0xFB4C after reset and restart.

Counters, in order from 0x140: ADC_SPACING, ADC_MISSING, TX_SPACING,
TX_MISSING, SAT_LC, SAT_FFE, SAT_DFE, SAT_TAIL, SAT_EC, SAT_TR, SAT_ADAPT,
COMMIT_REFUSED, ROLLBACK, PROJECT, REJECT, SLIP. A write of any value to a
counter clears it. A counter that counts in the same cycle as it is cleared
reads 1 afterwards.

The STATUS reset value shows restart active. Writes to an RW1C register clear
the bits written as one. A cause or event that is set in the same cycle as it is
cleared stays set.

Software clears EVENT and ALARM_CAUSE by writing back the value it read. This
clears exactly the bits that the read returned: a bit set at the edge that
ends the read's decode cycle or later was not returned, is not written as one
and stays set for the next read. Note that a counter write clears the whole
count, including counts made after the read.

APB timing
~~~~~~~~~~

We register the read data and the response at the end of the setup phase, so
prdata and pslverr come from flops and no path runs from paddr to prdata in
one cycle. APB holds paddr, pwrite, pwdata and pstrb stable from the setup
phase into the access phase, so nothing is lost by deciding early.

The decode cycle of a transfer is normally its setup phase (psel high, penable
low). At the edge that ends the decode cycle the block takes:

* the read value, from every register as it stands in the decode cycle;
* the PSLVERR decision, from the address, pwrite, pwdata, pstrb and the state
  in the decode cycle (pending requests, STATUS.SNAP_VALID, CTRL.RESTART and a
  pending echo coefficient write).

In the access phase that follows, pready is high, pslverr shows the decision,
and prdata holds the read value (zero for a write or a refused access). An
accepted write takes effect at the edge that ends its access phase, and a
request (commit, capture, rollback, rmax change, AGC gain) is issued in that
access phase. Outside the completing access phase prdata is zero and pslverr
is low.

A read therefore returns the value sampled by the edge that ends its decode
cycle. A change made at that edge or later (an event, a count, a flag of the
monitor or the sequencer) is not in the value read, and stays for the next
read. Wherever this note says that software sees a value from cycle c, a read
whose decode cycle is c or later returns it. A read whose setup phase
immediately follows the access phase of a write (back to back) returns the
written value.

A setup phase in a cycle in which the block is in reset (see "rst_n") is not
decoded. The first access phase after it finds no decode and gets one wait
state: pready is low in that cycle, which becomes the decode cycle, and the
access completes in the next cycle with pready high. The same holds for an
access phase that has no setup phase. Every other transfer has zero wait
states. Restart does not reset the APB slave.

.. list-table::
   :header-rows: 1

   * - setup phase in cycle s
     - decode cycle
     - pready low in
     - access completes in
   * - outside reset
     - s
     - none
     - s + 1
   * - in reset (the last reset cycle at the latest)
     - s + 1
     - s + 1
     - s + 2

A CMD.ROLLBACK write whose decode cycle finds STATUS.SNAP_VALID set and whose
access phase finds it clear (the first cycle of a restart, or an internal
restart, in the decode cycle) is answered without PSLVERR and requests no
rollback, as the restart drops any armed rollback.

Accesses that meet
~~~~~~~~~~~~~~~~~~

* A write of FFE_MASK, DFE_MASK or TAIL_CFG is applied to the datapath at the
  first boundary whose last window cycle is t + 1 or later (t being its access
  phase), or at once during restart. A read returns the written value at
  once. Every other configuration register takes effect in the cycle after its
  write.
* A decision's MSE update, BLW update, state transition and lock, hold,
  snapshot and rollback tests use MSE_CFG, the THR_* registers, AGC_LEN,
  TRAIN_CFG, SNAP_COUNT, BLW_CFG and CTRL as they stand after every write whose
  access phase is two or more cycles before its dec_strobe cycle, and after no
  write whose access phase is later than that cycle. A write in between may
  reach some of them and not others. A boundary uses CTRL.SNAP_EN, THR_SNAP,
  SNAP_COUNT and MSE_CFG as they stand in its last window cycle, and a rollback
  is counted against ROLLBACK_CFG.LIMIT as it stands in the third cycle after
  the boundary edge at which it lands.
* A write of AGC_GAIN outside restart drops the pending gain updates of earlier
  samples (see "Line conditioner").
* A write of ALARM_CAUSE or EVENT in the cycle a bit is set leaves that bit set.
* A read and an event that meet on one register (an EVENT or ALARM_CAUSE bit, a
  counter, a STATUS bit or a status value) are ordered by the edge at which the
  event changes the register. Inside the register block an EVENT or
  ALARM_CAUSE bit is set and a counter counts at the edge that ends the cycle
  of its event pulse. A STATUS bit or a status value (MSE, SNR, GOOD_MSE,
  BLW_EST, AGC_GAIN, TR_STATUS) changes at the edge at which its source
  changes. With the decode cycle d of the read:

  .. list-table::
     :header-rows: 1

     * - edge of the change
       - the read returns
       - afterwards
     * - the edge that ends d - 1 or an earlier edge
       - the new value
       - a write back of the value read clears the bit
     * - the edge that ends d (the setup edge), d + 1 (the access edge) or a
         later edge
       - the old value
       - the bit stays set through a write back, and the count is in the next
         read

* CTRL.RESTART written to 1 while a commit or capture is pending completes it at
  once under the restart rules.
