Cranesbill-RDC interface specification
======================================

Cranesbill-RDC is the read-channel data path between the ADC of a disk drive
and its LDPC decoder. It takes eight 6-bit samples per clock, equalizes them,
detects the bits with a tentative detector for the loops and an 8-state
Viterbi detector for the data, finds the sync mark and hands the sector to
the decoder as NRZ bits with erasure flags. A one-sector replay buffer lets
firmware run a sector again with other settings. This page specifies what is
seen at the ports and registers, fully enough to verify from. The internals
are in the architecture notes.

Clock and reset
---------------

The block has one clock domain (``clk``, 320 MHz, the sample rate divided by
eight) and one reset (``rst_n``, active low). The APB port runs on ``clk``.

``rst_n`` asserts asynchronously. Every register of the block, including the
active and shadow register copies, goes to its reset value at once. The
release is synchronized by two flops, so the block leaves reset on the second
rising edge of ``clk`` after ``rst_n`` rises. While reset is asserted and
until that release:

- ``pready`` is low, so no APB transfer completes. ``prdata`` and
  ``pslverr`` are zero.
- ``adc_data`` and ``read_gate`` are ignored.
- The decoder stream outputs are all zero (``dec_valid`` low), and a sector
  that was being delivered is dropped with no last beat.
- ``phase_word`` is 0 and ``irq`` is low.

The first clock after the release accepts an APB transfer and takes the
first sample of the read gate, at the third rising edge of ``clk`` after
``rst_n`` rises. A sector starts only on a high sample of ``read_gate`` that
follows a low sample taken after the release. A gate that is high in the
first clock therefore counts as already high, whether or not it was high
during the reset, and starts no sector until it has been sampled low. It is
not a sector, so its next rise starts one with no minimum gap.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 18 8 8 66

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Clock, 320 MHz.
   * - ``rst_n``
     - in
     - 1
     - Asynchronous reset, active low.
   * - ``adc_data``
     - in
     - 48
     - Eight 6-bit two's complement ADC codes, lane 0 (earliest) in bits
       [5:0]. Sampled on every rising edge of ``clk``.
   * - ``read_gate``
     - in
     - 1
     - High while the head is over a sector. Sampled with ``adc_data``.
   * - ``phase_word``
     - out
     - 7
     - Sampling phase to the external interpolator, 1/128 UI per step,
       modulo 1 UI. Registered. It goes to 0 at once when ``rst_n`` asserts,
       so the interpolator must resynchronize the word and slew every change
       it sees, the step to 0 at reset included, by at most 16 steps per
       clock.
   * - ``dec_nrz``
     - out
     - 8
     - Decoder stream data, one NRZ bit per lane, lane 0 first. 1 is a
       positive symbol.
   * - ``dec_erasure``
     - out
     - 8
     - Per-bit erasure flags.
   * - ``dec_valid``
     - out
     - 1
     - The beat carries sector data.
   * - ``dec_first``
     - out
     - 1
     - First beat of a sector (lane 0 is the first bit after the sync mark).
   * - ``dec_last``
     - out
     - 1
     - Last beat of a sector.
   * - ``dec_replay``
     - out
     - 1
     - The beat belongs to a replay pass.
   * - ``dec_abort``
     - out
     - 1
     - With ``dec_last``: the pass was cut short by a pre-emption and must be
       discarded.
   * - ``dec_tag``
     - out
     - 8
     - Sector tag of the beat.
   * - ``psel``, ``penable``, ``pwrite``
     - in
     - 1 each
     - APB4 control.
   * - ``paddr``
     - in
     - 12
     - APB4 byte address. Bits [1:0] are ignored.
   * - ``pwdata``
     - in
     - 32
     - APB4 write data.
   * - ``pstrb``
     - in
     - 4
     - APB4 write strobes, one per byte.
   * - ``pprot``
     - in
     - 3
     - APB4 protection. Ignored.
   * - ``prdata``
     - out
     - 32
     - APB4 read data.
   * - ``pready``
     - out
     - 1
     - APB4 ready.
   * - ``pslverr``
     - out
     - 1
     - APB4 error, asserted with ``pready`` for an unmapped address.
   * - ``irq``
     - out
     - 1
     - Interrupt, level, high while any enabled interrupt status bit is set.

All outputs are driven from registers.

Read gate, sectors and the minimum gap
--------------------------------------

A beat is the eight samples of ``adc_data`` sampled in one clock. A live
sector is the run of beats sampled while ``read_gate`` is high. Its first
beat is the start of the sector and its last beat, the one sampled in the
clock before ``read_gate`` is seen low, is the end.

Two sectors, live or replayed, always enter the front end at least eight
clocks apart: if the last beat of one sector enters in clock *t*, the first
beat of the next enters no earlier than clock *t* + 8. If ``read_gate`` rises
before clock *t* + 8 (inside the gap), the live sector starts in clock
*t* + 8 with the beats before it dropped, provided ``read_gate`` is still
high then. Such a sector carries the late-start flag in its status, and the
``LATE_START`` interrupt status bit is set when it starts. A gate that is low
again by clock *t* + 8 starts no sector, sets ``LATE_START`` and increments
``CNT_LATE_START``. A gap gives at most one late-start event however often
the gate rises inside it. Either way ``LATE_START`` and ``CNT_LATE_START``
read back changed from clock *t* + 8.

Every live sector gets the next value of an 8-bit tag counter when it starts.
While the replay buffer holds a locked sector the counter skips that sector's
tag, so no live sector starts with the tag of a sector that is locked then.
A held sector that is not locked is not skipped. When 256 live sectors start
without replacing it (with ``CTRL.CAPTURE_EN`` clear, for example), the next
one takes its tag, and a LOCK of that tag that reaches the buffer in or
after the clock in which that sector's first beat is sampled locks the held
sector while a live sector with the same tag is in flight.

Symbols of a sector are numbered from 0, the lane 0 sample of its first beat.

Data path arithmetic
--------------------

All arithmetic is two's complement. ``sat8(v)`` clips to [-128, 127] and
``>>`` is an arithmetic shift (rounding toward minus infinity), so
``(v + 2^(k-1)) >> k`` rounds half up. The sector sideband of a replay pass
selects the alternate settings listed in the register map for every beat of
that pass.

Front end
~~~~~~~~~

The front end works on quarter codes. For each lane, with sample *q* (four
times the ADC code *a* on a live sector, the interpolator's sample on a
replay pass, see Replay interpolator):

- ``d = q - FE_OFFSET - b`` where ``FE_OFFSET`` is in quarter codes and
  *b* is the baseline estimate in quarter codes (see Front-end loops).
- ``x = sat8((d * g + 128) >> 8)`` where *g* is the gain (unsigned, 8
  fraction bits, 256 = 1.0).
- Beats outside a sector give ``x = 0`` for every lane.
- A live sample is flagged full scale when its code is -32 or +31. A replayed
  sample carries the interpolator's full-scale flag (``frc_rpl_fullscale``).
- The envelope measure of a beat is the sum of ``|x|`` over its eight
  lanes shifted right by 3.
- The baseline measure of a beat is ``(Q + Q') >> 2``, where *Q* is the sum
  of the eight samples *q* of the beat and *Q'* that of the beat before it in
  the stream, in or out of a sector. On a live sector this is the sum of the
  16 raw codes. A replay pass keeps the fraction bits until the final shift,
  and a held pass gives exactly the live values from its second beat on.
  The measure of its first beat sums the beat before it in the pass's own
  stream, which the capture does not record.

Flags and measures are computed on every beat. At unity gain and zero offset
the front end output is four times the ADC code. The nominal ADC scale maps a
channel response of 1.0 to 20 codes.

Front-end loops
~~~~~~~~~~~~~~~

The gain loop and the baseline loop each keep an accumulator with 16
fraction bits below the applied value. Both are driven by the tentative
detector's error ``e`` and ideal sample ``i`` (see Tentative detector), one
update per error beat.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - State
     - Format
     - Value applied to a beat
   * - Gain *G*
     - 26 bits unsigned, ``g = G >> 16``
     - ``FE_GAIN`` on the first beat of a sector and while ``FE_AGC`` [8] is
       0, otherwise ``G >> 16``.
   * - Baseline *B*
     - 26 bits signed, ``b = B >> 16`` in quarter codes
     - 0 on the first beat of a sector. Otherwise the fast estimate while
       the thermal-asperity mode is on, ``B >> 16`` while ``FE_BLW`` [8] is
       1, and 0 while it is 0.

For an error beat with errors ``e_j`` and ideal samples ``i_j`` on lanes 0
to 7, with ``P = sum e_j * i_j`` and ``U = sum e_j``:

- ``G = clip(G - ((P * 2^12) >> s), 0, 2^26 - 1)`` with ``s = FE_AGC[4:0]``,
  a change of about ``-P * 2^-(s+4)`` gain LSB.
- ``B = clip(B + ((U * 2^16) >> s), -2^25, 2^25 - 1)`` with
  ``s = FE_BLW[4:0]``, a change of about ``U * 2^-s`` quarter codes.

The error of the beat that entered the front end in clock *t* updates the
state at the end of clock *t* + 14, and the first beat to use it enters in
clock *t* + 15. Further rules:

- An error beat adapts the loops only when its first symbol (lane 0,
  counted from symbol 0 of the sector) is at or above ``ADAPT_START``,
  live and replayed alike. The reset value, the reset ``TR_SWITCH``, keeps
  acquisition decisions and the periodic preamble out of the loops.

- An error beat updates a loop only when it belongs to the sector whose
  first beat entered the front end last and the loop is enabled in that
  error beat's own settings (``ALT_FE_AGC`` and ``ALT_FE_BLW`` on a replay
  pass). The errors of a sector that arrive after the next sector has
  started, and the updates in flight in that clock, are dropped.
- The first beat of a sector restarts both loops in the clock it enters:
  *G* takes the programmed gain with zero fraction and *B* is 0. A restart
  takes precedence over a freeze and over the thermal-asperity mode.
- The error of a beat on which the loop is frozen (see Faults, freeze and
  erasures) is dropped, and the state holds exactly in the clock it would
  have updated. The freeze is that beat's own, whatever the clock in which
  its error arrives.
- While the thermal-asperity mode is on in the clock a beat enters, that
  beat uses
  the fast estimate ``clip(((Q1 + Q2 + 8) >> 4) - FE_OFFSET, -512, 511)``,
  where *Q1* and *Q2* are the sample sums of the two beats before it in the
  stream, and *B* takes the same value with zero fraction. Errors and the
  baseline freeze are ignored in that clock. This holds whether or not the
  baseline loop is enabled. When the mode ends an enabled loop goes on from
  the last fast estimate.
- ``RB_GAIN`` and ``RB_BASELINE`` read the *g* and *b* applied to the beat
  that entered the front end in the clock before, which between sectors uses
  the live settings. With a loop enabled they therefore keep the last adapted
  value after the sector.

The loop gain grows with the target energy and with the DC gain of the
equalizer, so the step shifts must be chosen for the channel. The measures
below fix the conditions under which the loops are verified. The SNR is the
energy of the channel's symbol response over the noise variance at the ADC.
The gain and baseline measures, and the LMS measure (see Equalizer), run with
the fault detectors off (``FLT_SAT`` = 0, ``FLT_TA`` = 0x01F001FF,
``FLT_DROP`` = 0x00FF0000 and ``FLT_LOL`` = 0xFFFFFFFF), so that no loop is
frozen. Note that at the nominal scale the {1.0, 0.4, -0.1} channel peaks at
30 codes, one below full scale, so at 20 dB the reset saturation detector
would be active on most beats and freeze the loops.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Loop
     - Conditions
     - Measure and threshold
   * - Gain
     - ``FE_GAIN`` 512 or 128 (6 dB above or below unity) on a channel at
       the nominal scale, ``FE_AGC`` = 0x108, ``ADAPT_START`` = 0, baseline
       and LMS loops disabled, SNR at least 20 dB, a sector of at least
       16,384 symbols.
     - ``RB_GAIN`` read after the sector is within 4% of the least-squares
       gain, the value in 0 to 1023 that minimizes the mean squared error
       of the bit-true equalized samples (zero baseline, the programmed
       coefficients) against the ideal samples of the written bits over
       the last 8,192 symbols.
   * - Baseline
     - Symbol response {1.0, 0.4, -0.1} at the nominal scale, a first-order
       high-pass at 1/2,000 of the symbol rate ahead of the ADC, reset
       coefficients, ``FE_BLW`` = 0x106, gain and LMS loops disabled, SNR at
       least 20 dB, a sector of at least 32,768 symbols.
     - The error averaged over each 2,048-symbol window from symbol 4,096
       to the end of the sector has an RMS over the windows of at most 0.4.
   * - Freeze
     - Any enabled loop, frozen over a run of beats, thermal-asperity mode
       off.
     - The gain or baseline estimate applied to every beat entering from
       the clock after the update of the first frozen beat's error to the
       clock after the update of the last one is unchanged, bit for bit.
       The coefficients of a frozen LMS loop hold the same way.

Equalizer
~~~~~~~~~

``y(n) = sat8((sum_{k=0..9} c_k * x(n-k) + 128) >> 8)`` where *n* counts
samples across beats (lane 0 of a beat follows lane 7 of the one before),
``c_k`` are the live coefficients (10-bit signed, 8 fraction bits) and ``x``
is the front end output of the continuous stream, zero between sectors. All
eight lanes of a beat use the same coefficients. The reset table
(``EQ_COEF``) is 102 at tap 3 and 0 elsewhere, which takes the nominal ADC
scale to the target scale with a delay of three samples.

Each coefficient is the integer part of an accumulator ``A_k`` of 28 bits
signed with 18 fraction bits below the coefficient LSB, ``c_k = A_k >> 18``.
Reset loads every ``A_k`` with the reset table (102 at tap 3) and zero
fraction.

- At the first beat of a sector, with ``EQ_LMS`` [5] = 0, every ``A_k`` is
  loaded with ``EQ_COEF_k`` and zero fraction, and that beat already uses the
  table. With ``EQ_LMS`` [5] = 1 the accumulators keep the values the last
  sector left, so the first sector after reset starts from the reset table
  unless a new table was committed before it.
- A commit makes the table new when any of ``EQ_COEF0`` to ``EQ_COEF9`` was
  written since the commit before it was applied. Any write counts, whatever
  its value and byte strobes, so rewriting a word with its own value and
  committing restarts the adaptation from the table. A write in the clock a
  commit is applied counts for the next commit, as its value does. The next
  sector start, of a live sector or a replay pass, loads a new table as
  above whatever ``EQ_LMS`` [5] or ``ALT_EQ_LMS`` [5] says, and the table is
  then no longer new. Later sectors with [5] = 1 go on from the adapted
  values, and a commit without a coefficient write does not reload them.
  Until that sector start ``RB_COEF`` reads the values the last sector left.
- A commit is applied only while the data path is drained and no pass runs,
  so the sector start that loads a new table is that of the first sector or
  pass to run with the commit's settings. A commit applied while a replay is
  pending goes first, and the pass starts from the new table. A commit
  written while a pass runs waits for it, the pass runs on as it started,
  and the sector or pass after it starts from the new table.
- With ``EQ_LMS`` [4] set, the error beat of samples ``n0`` to ``n0+7``
  updates every tap *k* whose ``EQ_ADAPT_MASK`` bit is set (sign-error LMS):

  ``g_k = sum_{j=0..7} sgn(e(n0+j)) * x(n0+j-k)``

  ``A_k = clip(A_k - g_k * 2^(15-s), -2^27, 2^27 - 1)`` with
  ``s = EQ_LMS[3:0]``

  where ``sgn`` is -1, 0 or +1 and ``x(n0+j-k)`` is the front end sample
  that multiplied ``c_k`` to form ``y(n0+j)``. The change is
  ``-g_k * 2^-(s+3)`` coefficient LSB, exactly.
- The error of the beat that entered the equalizer in clock *u* updates the
  accumulators at the end of clock *u* + 11, and the first beat to use them
  enters in clock *u* + 12.
- The rules of the front-end loops for sector ownership, dropped updates,
  ``ADAPT_START`` and freeze apply, counted at the equalizer input instead
  of the front-end input and with the LMS freeze. A replay pass uses
  ``ALT_EQ_LMS`` and ``ALT_EQ_ADAPT_MASK``, the error beat's settings
  deciding an update and the first beat's settings deciding the source.
- ``RB_COEF0`` to ``RB_COEF9`` read ``A_k >> 18``, the coefficients the next
  beat will use.

With ``EQ_LMS`` [4] = 0 and [5] = 0 the coefficients equal the table for the
whole sector. The gain loop and the LMS loop both set the signal scale, so
when both run the main tap should be masked out of the adaptation.

The LMS and timing loops can trade the equalizer's delay against the
sampling phase, since a shift of the coefficients by a fraction of a tap
looks to the LMS loop like a phase error. The reset ``EQ_ADAPT_MASK``
(0x3F7) keeps tap 3 out of the adaptation and so pins the delay. The bound
below holds on the channel for which the reset timing gains are set (see
Lock target), with its least-squares table in ``EQ_COEF``, the reset adapt
mask and ``ADAPT_START``, ``EQ_LMS`` = 0x18 and the timing loop at its
reset gains, over a sector of ``SECTOR_BYTES`` = 4,864 at +200 and at
-200 ppm, from any start phase from -0.5 to +0.5 UI and at an SNR of
24 dB:

- the centroid of the coefficient magnitudes read from ``RB_COEF0`` to
  ``RB_COEF9`` during and after the sector, ``sum k*|c_k| / sum |c_k|``,
  is within 0.25 tap of that of the table,
- the sampling phase stays within 0.1 UI of its settled value from symbol
  256 on, by the rule of the lock target, and
- the delivered data are free of errors.

The LMS measure is taken with a table whose every coefficient is within 16
LSB of the least-squares coefficients, ``EQ_LMS`` = 0x18,
``EQ_ADAPT_MASK`` = 0x3FF, the gain and baseline loops disabled, an SNR of at
least 20 dB and a sector of at least 32,768 symbols. The coefficients read
from ``RB_COEF`` after the sector, applied bit-true to the sector's front end
output, must give a mean squared error against the ideal samples of the
written bits over the last 8,192 symbols of at most 1.2 times that of the
least-squares coefficients rounded to integers. The least-squares
coefficients minimize that error over the sector with the written bits known.

Target
~~~~~~

The target ``EQ_TARGET`` holds four 8-bit signed taps f0 to f3 in units of
1/32 (reset {32, 13, -3, 0}, the {1.0, 0.4, -0.1} channel). The
specification requires ``|f0|+|f1|+|f2|+|f3| <= 127``. The registers reject
nothing, but the behaviour of the detectors outside that range is not
specified. The ideal sample of symbols x(n) in {-1, +1} is
``f0*x(n) + f1*x(n-1) + f2*x(n-2) + f3*x(n-3)``.

Tentative detector
~~~~~~~~~~~~~~~~~~

The tentative detector decides x(n-2) from y(n-2), y(n-1), y(n) and the
prior decisions x(n-3), x(n-4) and x(n-5). The context index is
``ctx = 4*b(n-5) + 2*b(n-4) + b(n-3)`` where *b* is the decision bit (1 for
+1). At the start of a sector the prior decisions before symbol 0 are taken
as -1. The detector runs on the whole stream, and only decisions on beats of
a sector are defined.

The common terms are

- ``u0 = f0*y(n-2) + f1*y(n-1) + f2*y(n)``
- ``u1 = f0*y(n-1) + f1*y(n)``
- ``u2 = f0*y(n)``

Plane *p* (0 to 15) holds a trit vector (d0, d1, d2), a base threshold
``B`` and three feedback coefficients ``c0``, ``c1``, ``c2`` for x(n-3),
x(n-4) and x(n-5). Base and coefficients are in quarter units. For each
context the plane output is

- ``D = 4*(d0*u0 + d1*u1 + d2*u2) - B``
- ``O[ctx] = s0*c0 + s1*c1 + s2*c2``, with ``s_k = +1`` when bit *k* of
  ``ctx`` is 1 and -1 otherwise
- ``plane = 1`` when ``D >= O[ctx]``

The tie rule is therefore that an input exactly on a plane fires it. The
comparison is exact whenever every ``O[ctx]`` fits 18 bits signed. The model
refuses to emit a table that breaks this.

Each of the eight mapper terms has a 2-bit code per plane (00 ignore, 01 the
plane must be 1, 10 the plane must be 0, 11 reads as ignore) and an 8-bit
context enable. A term is true when its context enable bit for ``ctx`` is
set and every plane condition holds. The decision is +1 when any term is true
and -1 otherwise.

The detector also forms the ideal sample from its own decisions and the
error ``y(n) - ideal(n)`` (9-bit signed) for the loops. Its reset tables are
generated by the model for the reset target without a run-length code.

Main detector
~~~~~~~~~~~~~

The Viterbi detector has eight states. The branch into symbol *n* is indexed
by ``i = 8*b(n-3) + 4*b(n-2) + 2*b(n-1) + b(n)``, its ideal sample is the
target's ideal sample for those bits, and it is removed from the trellis when
bit *i* of ``VIT_MASK`` is 0. The branch metric is
``min(255, (y(n) - ideal)^2 >> VIT_BM_SHIFT)``.

Decisions are made in windows of the sector's symbols. Window *w* decides
symbols 64w to 64w+63. It starts at symbol 64w-32 (symbol 0 for window 0)
with all path metrics 0, and ends at symbol 64w+95 or at the last symbol of
the sector, whichever comes first. Symbols are taken two at a time, so a
path metric is updated as

``m'(s) = min over the four two-step paths into s of (m(s'') + bm1 + bm2) mod 4096``

where the minimum is taken with the modulo comparison (``a`` is less than
``b`` when ``(a - b) mod 4096 >= 2048``), paths that use a removed branch lose
against any that does not, and equal metrics go to the path from the lowest
state index two symbols back. The state after symbol *n* is
``4*b(n-2) + 2*b(n-1) + b(n)``. At the end of the window the best state is
the one with the smallest metric relative to state 0 (as a 12-bit signed
difference), lowest index on a tie, and its survivor gives the decided bits.
The best state is chosen by metric alone, so a window that ends at the end of
a sector can end on a state that the mask would not let the path leave.

The metric spread must stay below 2,048. The full mask keeps it at 765 or
less on any input, because every state can be reached from every other in
three symbols. A state whose every branch in is removed keeps the metric of
its best path through a removed branch, which can drift far from the others.
The run-length mask that forbids +-+ and -+- (0xD3CB) removes every branch
into states 010 and 101. It keeps the spread below 2,048 while no path
through those states fits the samples better than the best path of the code.
Samples that follow a forbidden pattern, or stay near 0 as in a dropout, can
carry it past 2,048 within a window, and the decisions of such a window are
free. Decisions under any other mask are outside the specification.

The decided bits keep the order of the symbols. The erasure flag of each bit
is the OR of the fault flags of the beats from ``ERASE_GUARD`` beats before
its beat to ``ERASE_GUARD`` beats after it, within the same sector. A
declaration of loss of lock also sets it on the last 65 beats of its sector
before the declaration (see Response).

Sync mark and framing
~~~~~~~~~~~~~~~~~~~~~

The sync pattern is the low ``SYNC_LEN`` bits of ``SYNC_PATTERN``, bit 0
received first. The mark is found at the first symbol *m* such that the
decided bits m-SYNC_LEN+1 to m differ from the pattern in at most
``SYNC_TOL`` places and ``SYNC_WIN_START <= m < SYNC_WIN_START +
SYNC_WIN_LEN``. Symbol *m* is the sync position reported in the status.
A ``SYNC_LEN`` above 32 acts as 32. Symbols from 65,536 on are never
searched, so a window that reaches past them ends there.

The sector data starts at symbol m+1 and is delivered as ``SECTOR_BYTES``
beats of eight bits, so lane 0 of the first beat is symbol m+1 and that beat
carries ``dec_first``. The beat with the last byte carries ``dec_last``.
Beats are contiguous from first to last. Decided bits after the last byte
are discarded.

- If the search window closes, or the sector ends, with no match, nothing is
  delivered and the sector ends with sync-miss status.
- If the sector ends before the last byte, the beat holding the last decided
  bit carries ``dec_last``, its lanes after that bit have NRZ 0 and the
  erasure flag set, and the status says short sector. A sector that ends
  exactly on a beat boundary after the mark but before any data has its
  status set to short with no beat delivered.
- ``SECTOR_BYTES`` runs from 1 to 4,864. The upper limit lets the sector, a
  1,024-symbol preamble and the mark fit the replay buffer. Other values are
  outside the specification.
- A match counts only when the whole pattern lies inside the sector
  (m >= SYNC_LEN - 1).
- ``SECT_BYTES`` counts the beats delivered, a partial last beat and an
  abort beat included.

The status of a sector is posted when its end leaves the framing stage. This
is never earlier than its last decoder beat.

Timing recovery
---------------

Timing recovery steers the sampling phase through ``phase_word``. On every
live sector it measures the preamble phase and moves the word to a
programmed target (zero-phase start), acquires on the preamble with a
data-aided phase detector, and then tracks with a Mueller-Muller detector on
the equalized samples. A second-order loop turns the detector errors into the
phase. A lock detector drives the sector's lock status and declares loss of
lock. In a replay pass the word holds, and a retimed pass steers the replay
interpolator instead.

Timing in this section is counted in clocks at the front-end output. A beat
sampled from ``adc_data`` at rising edge *e* is at the front-end output in
the clock that starts at edge *e* + 3, and beat *k* of a sector is there in
clock *c0* + *k*, where *c0* is the clock of its first beat. A word that
leaves the port in clock *t* (set by the edge that starts it) is applied by
the external interpolator to the beat sampled at edge *t* + 4, which reaches
the front-end output in clock *t* + 7.

Phase word and loop arithmetic
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A larger phase word samples later. The loop keeps a phase accumulator *A* of
7 integer and 16 fraction bits (modulo 1 UI) and a frequency *F*, signed, in
2^-16 steps per clock. Every clock

- ``A = A + F + P + Z`` (modulo 2^23), where *P* is the proportional term of
  the last detector error and *Z* the zero-phase-start move, both 0 in most
  clocks.
- The phase word moves toward the integer part of *A* the shorter way round
  (a difference of exactly 64 steps moves up), by at most 16 steps per
  clock. It is a registered output and is 0 in reset.

A detector error *e* is in 2^-16 steps and positive when the sampling instant
must move later. With the shifts *kp* and *ki* of the gain register in use,

- ``P = e >> kp`` and ``F = clamp(F + (e >> ki), -L, L)``, with ``>>`` the
  arithmetic shift. The limit *L* is 33,554 (500 ppm of the symbol rate, 0.512
  steps per clock) and 83,886 (1,250 ppm) in a retimed pass. The
  requirement asks for at least 1,000 ppm there, and the margin above it
  lets *F* follow the slow swing that the interpolator's phase-dependent
  delay puts on a pass at a large offset.
- *P* takes effect in the clock after the error is formed, and the new *F*,
  which *A* adds and ``RB_FREQ`` reads, one clock later. The *P* of a beat
  that is at the front-end output in clock *t* is in *A* in clock *t* + 6
  during acquisition and *t* + 15 during tracking.

With ``TR_CTRL.LOOP_EN`` = 0 no detector error is used, *A* adds the
``TR_FREQ`` that is active in each clock, and *F* (``RB_FREQ``) shows it one
clock later, also after a commit that changes it or turns the loop off.
``tr_lock`` and the loss of lock stay low. With ``ZPS_EN`` clear, *A* is then
loaded with ``TR_PHASE`` and zero fraction in the clock after the first beat
of a live sector enters the front end (clock *c0* - 1). With ``ZPS_EN`` set,
*A* is not loaded and keeps adding *F* through the sector start, and
zero-phase start moves it as with the loop on, so ``TR_PHASE`` has no effect.
With ``LOOP_EN`` = 1, *A* is not loaded at a sector start and *F* is
``TR_FREQ`` again from clock *c0* + 1. A commit that turns the loop on starts
*F* from the ``TR_FREQ`` active before it. With the loop on, the clamp to
[-*L*, *L*] acts in every clock, whether or not an error is used, so a
``TR_FREQ`` beyond it acts as -*L* or *L* from clock *c0* + 2, and from the
second clock after a commit that turns the loop on.

Sector schedule
~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Clock
     - Event (live sector)
   * - *c0*, *c0* + 1
     - Beats 0 and 1 settle and are not measured.
   * - *c0* + 2, *c0* + 3
     - Beats 2 and 3 are measured for zero-phase start.
   * - *c0* + 8
     - The move *Z* is in *A*. The word takes its first step in clock
       *c0* + 9.
   * - *S* = *c0* + 8 + *n*
     - The last step of the move leaves the port, with *n* = max(1,
       ceil(\|move\| / 16)), so *n* is 1 to 4. ``tr_slew_done`` is high in
       this clock only, also when the move is 0 or ``ZPS_EN`` is 0 (*n* = 1).
   * - *S* + 7 on
     - The acquisition detector uses each beat at the front-end output
       while its symbols are below ``TR_SWITCH`` (beat index times 8 less
       than ``TR_SWITCH``).
   * - *S* + 21 on
     - Once a beat at the front-end output has reached ``TR_SWITCH``
       symbols, the tracking detector is used instead. A tracking error is
       formed three clocks after its beat leaves the tentative detector and
       is used when that clock is *S* + 21 or later.

Beats before *S* + 7 carry samples taken before the move was applied, so no
detector error is used for them. A new sector start restarts the schedule.
Detector errors formed from clock *c0* on belong to the new sector, so those
of the previous sector still in flight then are dropped, and an error formed
before *c0* acts as usual.

Zero-phase start
~~~~~~~~~~~~~~~~

Let *s*\ (0) to *s*\ (15) be the front-end output of the two measured beats,
lane 0 of the first beat first. The preamble DFT is

- ``I = sum s(n) cos(pi n / 2)`` (that is s0 - s2 + s4 - s6 + ...)
- ``Q = -sum s(n) sin(pi n / 2)`` (that is s3 - s1 + s7 - s5 + ...)

and the preamble phase is ``atan2(Q, I) / (2 pi)`` of the 4 UI preamble
period, taken in UI modulo 1 UI, so that a later sampling instant gives a
larger phase. The angle is computed by a vectoring CORDIC after the vector is
turned into the first quadrant. It has nine iterations with the arctangent
constants 512, 302, 160, 81, 41, 20, 10, 5 and 3 (in 2^-10 UI) on the vector
scaled by 16, and it is within 5 x 2^-10 UI of the exact phase for vectors of
magnitude 32 or more.

The phase is rounded half up to a step (*m*, 0 to 127). The move is
``(TR_ZPS_TARGET - m) mod 128`` read as a signed 7-bit number (-64 to 63
steps). It is added to *A* at once, and the word slews to it as above, so a
move of -64 steps turns the word up by 64, which is the same phase. Because
*A* keeps adding *F* during the slew, the word equals the integer part of *A*
within one step in clock *S*. ``TR_ZPS_TARGET`` must be
programmed to the preamble phase, as defined here, that the channel has at
the sampling phase the tracking detector settles at.

Beats 2 and 3 are sampled with the words that leave the port in clocks
*c0* - 5 and *c0* - 4. A sector start with ``ZPS_EN`` set does not load
*A*, so the move is made from that word and the preamble lands at
``TR_ZPS_TARGET`` whatever word the previous sector left. With the loop off,
*A* in clock *c0* + 8 is *A* in clock *c0* - 6 plus 14 *F* plus the move.
With ``TR_FREQ`` = 0 and no slew in progress, ``RB_PHASE`` then holds the
word that sampled the two beats plus the move, with the fraction *A* had.

Detectors
~~~~~~~~~

- Acquisition. Each beat gives *I* and *Q* as above over its own eight
  samples, and the phase of that beat in 2^-10 UI, *theta*. The error is
  ``(8 * TR_ZPS_TARGET - theta) mod 1024``, read as a signed 10-bit number
  and multiplied by 2^13, so 1 UI of phase error is 2^23. It does not depend
  on the signal level.
- Tracking. With *y* the equalized samples and *d* the tentative detector's
  ideal samples of a beat, index -1 being lane 7 of the beat before it, the
  error is ``2^9 * sum_{k=0..7} (y(k) d(k-1) - y(k-1) d(k))``. Its slope
  depends on the channel and the target. For the {1.0, 0.4, -0.1} target it
  is about 2^23 per UI, and for {24, 24, -24, -24} about 2.5 times that, so
  the tracking gains are set for the target in use.

``TR_GAIN_ACQ`` applies to acquisition errors and ``TR_GAIN_TRK`` to tracking
errors, ``ALT_TR_GAIN_ACQ`` and ``ALT_TR_GAIN_TRK`` in a retimed pass.

Coasting
~~~~~~~~

The timing freeze is counted on the error's own beat. The error of a beat
on which timing is frozen (see Faults, freeze and erasures) is discarded:
*P* is 0, *F* holds, and *A* keeps adding *F*. The lock detector holds its
state too. An acquisition error is formed four clocks and a tracking error
13 clocks after its beat is at the front-end output, and the error of the
first beat after the holdoff is used again.

Lock and loss of lock
~~~~~~~~~~~~~~~~~~~~~

Each used detector error (in a held pass, each error the schedule would use)
gives a magnitude ``min(65535, |e| >> 11)`` in 2^-12 UI. The lock detector
keeps its average *M* with four fraction bits, from 0 at the sector start,
as ``M = M + ((magnitude - M) >> 4)`` on the value with its fraction bits,
and compares the integer part of *M*.

Each tracking error also gives two sums over the eight samples of its beat.
With *y* the equalized samples, *d* the ideal samples and the decision error
``v(k) = y(k) - d(k)``, index -1 being lane 7 of the beat before as in the
tracking detector, they are

- the swing ``s = sum_{k=0..7} min(255, |v(k) - v(k-1)|)``,
- the level ``l = sum_{k=0..7} |d(k)|``.

A tracking error is judged by the swing rule when it is used, its beat is
not flagged for erasure (see Response) and the asperity fault is not active
on its beat. Every judged error updates the swing
average *S*, kept with two fraction bits as ``S = S + ((s - S) >> 2)``, and,
while the swing rule is not armed, the level average *L*, kept with four
fraction bits as ``L = L + ((l - L) >> 4)``. *L* holds while the rule is
armed. Both start from 0 at the sector start, and they are compared on their
values with the fraction bits.

- ``tr_lock`` is high once *M* has been at or below ``TR_LOCK[15:0]`` for
  ``TR_LOCK[23:16]`` consecutive errors, and drops with the first error that
  leaves *M* above it.
- Loss of lock is declared by the first of three rules. The threshold rule
  declares when a tracking error leaves *M* above ``FLT_LOL[15:0]``. The
  swing rule keeps a count *C* from 0 to 16. Each judged error after the
  rule is armed raises *C* by one when it leaves 16 *S* above 7 *L* and
  lowers it by one otherwise, and the rule declares at a judged error that
  leaves *C* at 16, except in the window after an asperity (below). The
  acquisition limit declares when the beat with index ``FLT_LOL[31:16]``
  is at the front-end output, ``tr_lock`` is low and no beat before it in
  the sector has had the asperity fault active.
- The threshold rule is armed only once 2 x ``TR_LOCK[23:16]`` consecutive
  tracking errors have left *M* at or below ``TR_LOCK[15:0] >> 1``, so
  neither the settling after the change from acquisition to tracking nor a
  dip while the loop still pulls in a frequency offset is taken for a
  locked loop. The swing rule is armed once 2 x ``TR_LOCK[23:16]``
  consecutive judged errors have left 4 *S* at or below *L*. A loop that
  never gets that low is judged by the acquisition limit alone.
- A timing freeze restarts the arming counts of both rules and sets *C*
  to 0, and so does the tracking error of a flagged beat, or of a beat on
  which the asperity fault is active, for the swing rule. A rule that is armed
  stays armed through any freeze, so a loop that comes out of a coast off
  its phase is declared as soon as the rule sees it. Once declared, loss of
  lock holds until the next sector starts. A sector shorter than
  ``FLT_LOL[31:16]`` beats is never judged by the acquisition limit.
- ``FLT_LOL[15:0]`` = 0xFFFF, which *M* can never pass, turns the swing
  rule off as well, so ``FLT_LOL`` = 0xFFFFFFFF keeps loss of lock out of
  reach.
- The tracking error of a beat on which the asperity fault is active
  disarms the threshold rule, which is armed again by its own count. The
  swing rule stays armed and does not judge that error. It does not
  declare in the window of the used tracking errors, judged or not, that
  follow the last such error of the sector: 50 errors when the baseline
  loop of the sector (``FE_BLW``, or ``ALT_FE_BLW`` in a replay pass) is
  enabled, 96 when it is not. *C* moves inside the window as elsewhere,
  so a count that is at 16 there declares at the first judged error after
  the window that leaves it at 16. The acquisition limit is applied when
  the beat ``FLT_LOL[31:16]`` beats after the last beat of the sector with
  the asperity fault active is at the front-end output, so a loop that
  has not locked again by then is declared.
- ``tr_lock`` and the loss of lock are cleared in clock *c0* + 1 of every
  sector and describe that sector until clock *c0* + 1 of the next one.
  Both stay low while ``LOOP_EN`` is 0.

``SECT_STATUS.LOCKED`` reports the sector's own ``tr_lock``, taken as the
register map states.

The reset values of ``TR_LOCK`` and ``FLT_LOL`` are set for the
{24, 24, -24, -24} target on a Lorentzian channel, where the tracking
detector's slope, and with it *M*, is about 2.5 times that of the reset
target. Another target needs its own values. The threshold rule declares a
slip that holds *M* above ``FLT_LOL[15:0]``, but near a half-UI offset the
Mueller-Muller error sits at the unstable zero of its S-curve and *M* stays
low while the decisions are wrong. The swing rule covers that case. Its
thresholds are ratios to the level of the ideal samples and have no
register. The difference of adjacent decision errors drops an offset that
the two samples share, such as an asperity tail that is no longer
flagged, and *L* is held so that a loss of gain that leaves the decisions
at zero does not shrink the reference. Where the channel is sampled moves
the margin. With each transition sampled at its peak, the swing near half a
UI is smaller than with each transition midway between two samples and
hovers around 9/16 *L*, while a locked sector stays far below it. The
threshold of 7/16 *L* and the count that falls by one, rather than
restarting, keep such a swing building up. Sixteen errors above the threshold
let a fault that is flagged some beats after its start (an overdrive
before the saturation count is reached) clear the count before it
declares. A tracking error is formed 13 clocks after its beat and the
count takes 16 or more errors, so a step that puts the phase near half a
UI is declared some 30 to 50 beats after it, within the 65 beats that a
declaration erases (see Response). A step of a whole symbol leaves the
sampling phase and the decisions right, one symbol early or late, and is
not seen by any rule. Because the rules stay armed through a freeze,
``FLT_LOL[15:0]`` must also clear the rise of *M* while the loop resettles
after a harmless coast.

An asperity is treated differently from other coasts because its tail
still offsets the samples after the fault clears (by about 12 codes at the
reset ``FLT_TA`` clear threshold). The decision errors of that offset raise
*M* above ``FLT_LOL[15:0]`` for tens of beats while the sampling phase
stays right, and a declaration would erase the rest of the sector and
freeze its adaptive loops, so the threshold rule is disarmed and the
acquisition limit waits for the asperity. The difference of adjacent
decision errors drops the offset itself, but while the tail is still large
the tentative decisions can be wrong for tens of errors in a row with the
phase right, and for longer with the baseline loop off, so the swing rule
does not declare in its window. The two window lengths are set from the
tails of the recovery target's asperity with the baseline loop on and of
64-code asperities decaying over 500 symbols with it off. Because the count goes on inside the
window, a step in the tail is declared at the first error after the
window, about 63 beats after the window starts, so a step that comes with
the window's first errors is declared at the edge of the 65 beats that a
declaration erases. With the baseline loop off, a step in the first 30 or
so errors of the longer window is declared too late for the erasures to
reach its first bits.

Replay passes
~~~~~~~~~~~~~

*A* keeps the value it has in the clock the first beat of a replay pass
enters the front end. It adds *F* again from the clock after the first beat
of the next live sector enters the front end (clock *c0* - 1 of that sector),
where with the loop and zero-phase start off it is loaded with ``TR_PHASE``
as above. The phase word holds with *A* and moves again one clock after it.

- Held pass. The schedule runs as for a live sector with a move of 0, and no
  detector error reaches *P* or *F*. With the loop on, *F* is ``TR_FREQ``
  from clock *c0* + 1 of the pass. The detector errors feed the lock
  detector alone, so a held pass reports lock and loss of lock for the
  replayed samples.
- Retimed pass. Zero-phase start measures beats *b* + 1 and *b* + 2 of the
  pass, where *b* is the recorded slew beat of the captured sector, and (with
  ``ZPS_EN`` set) moves a separate replay phase accumulator by the move at
  once. A pass that estimates its frequency (below) makes this move from
  its first free pair instead, with ``ZPS_EN`` clear too. *F* starts in clock *c0* from the
  frequency seed of the captured sector when it has one, and the limit *L*
  is 83,886. Acquisition and
  tracking follow as in a live sector with the alternate gains, on the
  replay accumulator. With ``ZPS_EN`` clear a pass that makes no frequency
  estimate (below) never moves, so it does not wait for a move: its
  schedule runs as if *S* + 7 were clock *c0* + *b* + 1, and acquisition
  uses every beat from *b* + 1 on except *b* + 2, whose angle is the
  pair's.
- Retimed pass without a seed. When the captured sector offers no seed, *F*
  starts from 0 and the pass estimates the frequency on the preamble, as
  described below.
- ``tr_itp_phase`` is the replay phase that the interpolator applies. It
  follows the integer part of the replay accumulator the shorter way at up
  to 31 steps per clock, so a zero-phase-start move takes one to three
  clocks, and *S* is the clock of its last step (*n* = 1 for a move of up
  to 31 steps, 2 up to 62, else 3). The replay accumulator is 0 outside a
  retimed pass, from the second clock after the pass's last beat is at the
  front-end output, and ``tr_itp_phase`` returns to 0 at the same rate.

Frequency estimate
~~~~~~~~~~~~~~~~~~

A retimed pass without a seed measures the preamble phase of pairs of
adjacent beats, the same way as the zero-phase-start pair, and sets *F*
from the drift between two of them. Pair *e* is beats *e* - 1 and *e*, and
every pair from *e* = *b* + 2 on is measured, one per beat, while the
estimate is pending. The estimate is made only on the preamble, and
``TR_SWITCH`` must not exceed the preamble length. Let *B* be
``TR_SWITCH`` / 8 rounded down, taken from the active ``TR_SWITCH`` when
the first beat of the pass is at the front-end output. A commit cannot
change it while the pass is in flight (see Commit). A pass estimates
only when 8 x (*b* + 11) <= ``TR_SWITCH``, and a pass that does not
estimate runs as a pass with a seed of 0.

A pair is free when the faults of the pass freeze timing on neither of
its beats. That freeze is the one that the fault detectors and
``FLT_HOLDOFF`` give without the recorded spans (see Response), because
the detectors judge the replayed codes as they judge a live sector. A beat
that only a recorded span freezes (see Spans in a replay pass), such as a
beat of the lead or of a merged gap, therefore counts as free, although
its detector error is still discarded. The exception is a span beat whose
envelope measure is below the dropout threshold (``FLT_DROP`` [9:0]) while
``ALT_SPAN`` freezes timing. A dropout is raised only on the last of its
*T* low beats and its recorded span starts *T* - 1 beats earlier, so those
beats carry no preamble before any fault of the pass is active on them.
The rules are as follows.

- The first free pair makes the zero-phase-start move, whether or not
  ``ZPS_EN`` is set, and no frozen pair makes a move. Its samples need
  not carry the preamble phase.
- The estimate is made on the first free pair *e* whose partner, pair
  *e* - 16, is free. It is made over *D* = 16 beats.
- The 16-beat estimate lets the second move reach beat *B* only for
  *e* <= *B* - 12, and only a pass with 8 x (*b* + 30) <= ``TR_SWITCH``
  has such pairs. In a shorter pass, and once a longer one has passed
  pair *B* - 12 without an estimate or has found no free pair up to
  *B* - 28, a free pair *e* from the next one on whose partner 16 pairs
  before is not free makes an 8-beat estimate when pairs *e* - 2, *e* - 8
  and *e* - 10 are free. At the last pair, *B* - 1, a free pair *e* - 8
  alone is enough. A pair that was not measured is not free.
- A pass that has no free pair up to its set point takes the set-point
  pair, and all pairs measured before and after it, as free in the rules
  of this list. The set point is pair *B* - 12, or pair *B* - 9 in a pass
  whose first pair, *b* + 2, comes after *B* - 12. The set-point pair
  makes the zero-phase-start move, or only the second move when it
  completes the estimate itself. Such a pass completes its estimate by
  pair *B* - 1 at the latest. The phases of these pairs carry the offset
  of the faults that froze them, which cancels in the drift as far as it
  is the same in both pairs. The move takes that offset whole, and
  tracking must pull it in.
- The last pair measured is *B* - 1. A pass that found a free pair by
  its set point and completes no estimate up to *B* - 1 ends the
  estimate there without a value. *F* then stays at 0, no second move is
  made, and *S* is clock *c0* + *B* + 4.

A retimed beat is interpolated at the value that ``tr_itp_phase`` had six
clocks before the beat is at the front-end output. For each pair let
*theta* be its unrounded phase in 2^-10 UI and *r* the sum of the phases
applied to its two beats, each taken as a signed 7-bit number with its two
low bits cleared (the interpolator reads the table at 1/32 UI). The phase
of the pair without the phase applied to it is ``u = (theta - 4 * r) mod
1024``, and *u(k)* is that of pair *k*. For the completing pair *e* the
drift is, read as a signed 10-bit number,

- ``d = (u(e) - u(e - 16)) mod 1024`` over 16 beats,
- ``d = (u(e) - u(e - 8) + u(e - 2) - u(e - 10)) mod 1024`` over 8 beats,
- ``d = 2 * (u(e) - u(e - 8)) mod 1024`` over 8 beats at the last pair
  when pair *e* - 2 or *e* - 10 is not free.

Each is a drift over 16 beats. A drift of 1,000 ppm moves the phase by
0.128 UI (*d* of about 131) over 16 beats. No detector error is used while
the estimate is pending, so *r* changes only with the first move.

In the clock the completing pair's angle is ready, *F* becomes
``clamp(-d * 2^9, -L, L)`` and the second move enters the replay
accumulator. The second
move sets the integer part of the replay accumulator to ``(TR_ZPS_TARGET -
m2) mod 128``, so the move is ``(TR_ZPS_TARGET - m2 - a) mod 128`` read as a
signed 7-bit number, where *a* is that integer part before the move. Here
*m2* is ``(u(e) + lead) mod 1024`` rounded half up to a step. The lead is
the drift at the unclamped *F* from the accumulator that the pair shows to
the first clock in which the new *F* acts. A pair whose first beat is *k*
shows the accumulator of clock *c0* + *k* - 6.5, so the lead covers 12.5
clocks, ``lead = floor(25 * d / 32)`` in 2^-10 UI. The move is in the replay accumulator in clock
*c0* + *e* + 5, the first in which the new *F* acts, ``tr_itp_phase`` takes
a move of up to 31 steps in the next clock, and beat *e* + 12 is the first
one sampled after it. A move of more
than 31 steps reaches the samples one or two beats later. The second move
aims at ``TR_ZPS_TARGET``, which is also the acquisition detector's target.
*S* is then the clock of its last step, and acquisition and tracking follow
from it as above. Errors formed before this *S* + 7 are not used, and the
lock detector starts from this *S* too.

A pass that ends before its estimate is complete has used no detector
error. Its lock state follows the rules of Lock and loss of lock as in any
sector, so ``tr_lock`` is low and ``SECT_STATUS.LOCKED`` is 0, and loss of
lock is declared only by the beat-index rule, when the pass reaches beat
``FLT_LOL[31:16]``. The estimate is dropped when the pass ends.

The estimate is exact for the interpolator's phase only when the
de-rotation is a multiple of four steps, which holds for a capture whose live
loop was off after its slew beat. Otherwise *r* can be off by up to three
steps, about 180 ppm of *F* over 16 beats and more over 8, which the loop
pulls in. The noise of the pairs' phases weighs about 1.4 times as much in
an 8-beat estimate as in a 16-beat one, and twice as much at the last pair,
so 8 beats are a fallback for a short preamble or for frozen pairs and not
a replacement for 16 beats. Apart from the noise, a drift carries a gain
error that depends on the captured phase and grows with the offset. At one
sample per symbol the third harmonic of the preamble aliases onto the
preamble frequency, so the measured phase departs from the sampling phase
by a term that repeats every UI. A pass whose second move lands after
beat *B* starts tracking from the phase that the first move left,
drifting at the whole offset until then.

Seed offer
~~~~~~~~~~

A live sector offers its *F* as the frequency seed once, through
``tr_seed_take``, which is high for one clock with the seed on ``tr_freq``
in that clock. That is the clock after the first clock of the sector in
which the first loss-of-lock rule is armed or, if there is none, the clock
after beat 192 of the sector is at the front-end output when *F* is at
-33,554 or +33,554 then. A loop pinned at its limit has not locked, but
the sign and half of the offset are still a better start than 0. Nothing
is offered while ``LOOP_EN`` is 0 or in a replay pass. Because de-rotation
takes the live moves out of the captured samples, the retimed stream runs
at the disk's own frequency, which the live *F* estimates, and a retimed
pass need not pull in the whole offset from 0.

Registers
~~~~~~~~~

The fields and reset values of the timing registers (``TR_CTRL`` to
``TR_LOCK``, ``FLT_LOL``, ``ALT_TR_GAIN_ACQ`` and ``ALT_TR_GAIN_TRK``) are
given once, in the register map (Datapath settings).

Lock target
~~~~~~~~~~~

The requirement is that timing locks within 256 preamble symbols from a
0.5 UI phase offset at a 200 ppm frequency offset. Locked means that the
sampling phase stays within 0.1 UI of its settled value from symbol 256 to
the end of the sector, and that the tentative decisions on the preamble are
correct from symbol 256 on. The budget rests mostly on the accuracy of
zero-phase start and on the drift until the first acquisition correction
reaches the samples. With a move of four slew clocks that correction leaves
the port in clock *c0* + 26 and reaches the samples from beat 33 (symbol
264), and from beat 30 (symbol 240) with one slew clock, while 200 ppm moves
the phase by 0.0016 UI per clock.

A retimed pass without a seed must lock, by the same rule but from symbol
``TR_SWITCH`` on, on a sector captured at any offset up to 1,000 ppm either
way (the range the retimed integrator must cover), and deliver every byte
that a live pass at 0 ppm would.

The lock test runs 20 sectors (+0.5 and -0.5 UI, +200 and -200 ppm, five
seeds each) through the testbench's Lorentzian head model at the reset gains.
A second run takes 202 sectors, with start phases from -0.5 to +0.5 UI in
steps of 0.01 UI at +200 and -200 ppm, each with its own noise and data.
Every sector must meet the lock rule.

Recovery target
~~~~~~~~~~~~~~~

The requirement is that loops and decisions recover within 64 symbols after a
thermal asperity ends. The asperity is added to the read-back signal ahead of
the ADC, in the data of a sector. It rises linearly to its peak *H* over 8
symbols and then decays as *H* exp(-*t* / *tau*), and it ends at the first
symbol at which it has fallen to 10 % of the preamble peak. The target applies
to *H* from 40 to 64 codes and *tau* from 300 to 500 symbols under these
conditions:

- a Lorentzian channel of PW50 2.0 UI with a peak of 18 codes per isolated
  transition and Gaussian noise of 0.6 codes RMS, the target {24, 24, -24,
  -24} with its least-squares table in ``EQ_COEF`` and the FDTS tables built
  for it,
- any start phase from -0.5 to +0.5 UI and any offset up to 200 ppm either
  way,
- ``TR_CTRL`` = 3 with ``TR_ZPS_TARGET`` set for the channel, the baseline
  loop on (``FE_BLW`` = 0x108) and ``ADAPT_START`` = 0,
- every fault, lock and holdoff register at its reset value, so that the
  loss-of-lock detector is on.

The sector has recovered when, from 64 symbols after the asperity ends,
every tentative and main decision is right, no decoder bit is erased and the
sampling phase is within 0.1 UI of its settled value. No tolerance is set on
the gain, baseline and LMS states. The baseline loop is part of the
conditions because without it the whole tail reaches the equalizer once the
asperity fault clears, and it can pull the sampling phase off by more than
the tolerance. Note that the bits decided between the end of the fault and
64 symbols after the end of the asperity are outside the target, and some of
them can reach the decoder wrong and unerased.

Decoder stream
--------------

The decoder stream has no ready. Within a sector ``dec_valid`` is high in
every clock from the first to the last beat. Every beat carries the tag and
the replay flag of its sector. In a clock without a beat every decoder
stream output is 0. ``dec_first`` and ``dec_last`` are on the same beat for
a one-byte sector.

A decoder beat is on ``dec_*`` 77 clocks after the beat that holds its last
symbol enters the front end, and it leaves the framing stage in the clock
before. A partial last beat comes one clock after the beat before it, or
with that latency when it is the sector's only data beat. The status of a
sector, with its counters, interrupt status bits and ``STATUS.DRAINED``,
reads back from 78 clocks after the sector's last beat enters the front
end, or 79 when the sector ends with a partial decoder beat.

A replay pass that is pre-empted after its first beat was delivered ends with
one beat carrying ``dec_last`` and ``dec_abort``, with NRZ 0 and every
erasure flag set. A pass is complete, and its request is done, once its last
beat or its sync-miss status leaves the framing stage. A read gate after that
stops only the remaining pad reads of the pass.

A pre-empted pass still posts a status when its end leaves the framing
stage, whether or not its output had started. That status has
``SECT_STATUS.ABORT`` set and ``SYNC_MISS`` clear, and its ``SYNC_FOUND`` and
``SECT_SYNC_POS`` are free. Like every posted status
it sets ``SECTOR_DONE`` and counts in ``CNT_SECTORS``. A pass that was
already complete when the read gate rose is not aborted.

APB4
----

The APB port follows AMBA APB4 with ``clk`` as PCLK.

- Writes complete with no wait state (``pready`` high in the access phase).
- Reads have one wait state (``pready`` low in the first access cycle). A
  read returns the register as it is in that first access cycle.
- A transfer whose setup phase falls in reset waits until its address has
  been registered after the release. It completes, read or write, with
  ``pready`` high in the third clock after the release.
- An unmapped address, read or write, completes with ``pslverr`` high and
  has no effect. A read of an unmapped address returns 0.
- ``pstrb`` selects the bytes written. A write with ``pstrb`` = 0 leaves
  the register unchanged, but it still counts as a write of an ``EQ_COEF``
  register (see Equalizer). A command or write-one-to-clear bit acts only
  when the strobe of its byte is set.
- A write to an RO register completes without ``pslverr`` and has no
  effect.
- Bits not listed in a register read as 0 and ignore writes. Readback
  fields are zero-extended.
- ``irq`` rises in the clock after the status bit that causes it is set.
- A ``BUF_CMD`` write acts on any value of ``OP``, and an operation other
  than 1 to 4 has no effect. ``TAG`` reads as 0 when byte 1 is not strobed.

Commit
~~~~~~

Every datapath setting and table (0x100 to 0x7FF) has a shadow copy, which
APB writes and reads, and an active copy, which the data path uses. A write
to ``COMMIT`` with bit 0 set requests a copy of the whole shadow set into the
active set and sets ``COMMIT_PENDING``. The copy is made in one clock, on the
first clock in which the data path is drained and no replay pass is running,
and ``COMMIT_PENDING`` clears in that clock. The data path is drained when no
sector is in flight between the ADC input and the decoder stream.
``STATUS.DRAINED`` goes low in the clock after the first beat of a live
sector is sampled, or after the first beat of a pass is taken from the
replay interpolator, and goes high in the clock after the status of the
last sector in flight is posted. The active set written by the copy in clock
*k* acts from clock *k* + 1, and a sector whose first beat is sampled in
clock *k* uses it. A pending replay does not hold off the copy.

A write to a shadow register while a sector is in flight changes the shadow
copy only. Writing ``COMMIT`` again while it is pending has no further
effect.

A replay pass reads its alternate settings, the timing mode
(``ALT_TR_MODE``), the retimed gains (``ALT_TR_GAIN_ACQ``,
``ALT_TR_GAIN_TRK``) and the span settings (``ALT_SPAN``) among them, from
the active set. The rule is that a pass uses the values that are active in
the clock it starts, for its whole length. This holds because a pending
replay does not start while a commit is pending, and a commit is not applied
while a replay runs or the data path holds any of its beats. A ``COMMIT``
that is pending when a replay could start is therefore applied first, and
the pass uses the new values. A pass that is pre-empted and runs again takes
the values active when it starts again, and the automatic timing mode is
decided again at that start.

Faults, freeze and erasures
---------------------------

Four fault detectors watch every sector, live or replayed. Saturation,
thermal asperity and dropout judge each beat as it leaves the front end,
from its full-scale flags, envelope measure and baseline measure (see Front
end). Loss of lock is declared by timing recovery. Beats outside a sector
are ignored. At the first beat of a sector every fault is inactive, every
count is zero and no loop is frozen, and that beat is judged from this
clean state. Below, beat *n* is the beat numbered *n* from 0 within its
sector.

.. list-table::
   :header-rows: 1
   :widths: 16 60 24

   * - Fault
     - Active on beat *n* when
     - Settings
   * - Saturation
     - Windows of *W* beats tile the sector from beat 0. The fault is active
       when the full-scale flags counted in the window of beat *n*, from its
       first beat up to and including beat *n*, number at least *C*, or when
       the window before it ended with at least *C*.
     - ``FLT_SAT``: *C* = [7:0], *W* = [15:8]. *C* = 0 disables the
       detector, *W* = 0 acts as 1.
   * - Thermal asperity
     - The fault is raised on a beat whose baseline measure is greater than
       the set threshold. Once raised it stays active until a beat whose
       measure is less than the clear threshold, and it is inactive on that
       beat. The measure and both thresholds are signed.
     - ``FLT_TA``: set [9:0], clear [25:16]. A replay pass uses
       ``ALT_FLT_TA``.
   * - Dropout
     - The envelope measure is less than the threshold on beat *n* and on
       the *T* - 1 beats before it in the sector. The first beat whose
       envelope is not below the threshold clears the fault.
     - ``FLT_DROP``: threshold [9:0] unsigned, *T* = [23:16], *T* = 0 acts
       as 1.
   * - Loss of lock
     - Timing recovery has declared loss of lock for the sector by the
       clock in which beat *n* leaves the front end, and *n* > 0. The fault
       then stays active to the end of the sector.
     - ``FLT_LOL`` (timing recovery)

Timing recovery restarts its lock state as the first beat of a sector leaves
the front end, so a loss of lock declared in the sector before never affects
the next one. It judges a beat some clocks after the beat has left the
front end, so the loss-of-lock fault is active only from the beat that
leaves once the loss is declared. Of the beats already past, the last 65
are erased by the declaration itself (see Response).

Response
~~~~~~~~

Each fault has a 5-bit response in ``FLT_MASK``: freeze timing, freeze LMS,
freeze gain, freeze baseline, erase.

- A beat is flagged when a fault that is active on it has its erase bit set.
  The main detector erases the bits of a flagged beat and of
  ``ERASE_GUARD`` beats on either side (see Main detector), and a sector
  with a flagged beat sets ``SECT_STATUS.FAULT``.
- A declaration of loss of lock also erases the beats that its sector has
  already sent past the front end, when the erase bit of loss of lock is
  set. Let *t* be the first clock in which loss of lock is declared for the
  sector. The main detector erases the bits of every beat of that sector
  that was at the front-end output in clocks *t* - 65 to *t* - 1, so with
  the fault active from beat *n* on, beats *n* - 65 to *n* - 1 are erased.
  These are the sector's beats still inside the main detector, so no bit
  that has not left it goes out unerased. They are erased without being
  flagged, so the guard does not widen them and they do not set
  ``SECT_STATUS.FAULT``. A declaration erases in this way only when it
  counts for the sector's loss-of-lock bit (see Sector fault status), also
  when it comes after the sector's last beat.
- A loop is frozen on a beat on which a fault whose mask names it is
  active. After the last beat with an active fault, every loop named by a
  fault since the last fault-free beat stays frozen on ``FLT_HOLDOFF`` more
  beats. A holdoff of 0 releases the loops on the first fault-free beat. A
  fault that starts during the holdoff extends it and adds its own mask.
- A loop takes no update from the error of a beat on which it is frozen,
  and the freeze is counted at that loop's own stage, so the holdoff is a
  number of beats after the fault in every loop. A fault on beats *k* to
  *m* therefore keeps each named loop from the errors of beats *k* to
  *m* + ``FLT_HOLDOFF``, and the loop takes the update of beat *k* - 1 and
  of beat *m* + ``FLT_HOLDOFF`` + 1 when it is enabled and nothing else
  holds it. The update clocks are given with each loop.
- The thermal-asperity mode of the baseline loop is on while the asperity
  fault is active and ``FLT_TA_COMP`` [0] is set (``ALT_FLT_TA_COMP`` on a
  replay pass).
- The asperity mode that beat *n* causes is applied in the clock after
  beat *n* leaves the front end. Beats of a sector are contiguous, so that
  is the clock in which beat *n* + 3 enters the front end. It drops in the
  clock after the first beat of the next sector enters the front end.

The reset mask of loss of lock (0x1E) freezes the LMS, gain and baseline
loops and erases, and it leaves timing running.

Sector fault status
~~~~~~~~~~~~~~~~~~~

``SECT_STATUS`` [19:16] holds one bit per fault (saturation, thermal
asperity, dropout, loss of lock), set when the fault was active on at least
one beat of the sector. The loss-of-lock bit is also set when timing
recovery declares the loss after the sector's last beat has left the front
end, up to the clock in which the next sector's first beat leaves the front
end or the 16th clock after the last beat, whichever comes first.
``SECT_STATUS.SPAN_OVERFLOW`` is set when the sector had more than four
defect spans. Both are posted with the rest of the sector status, also for
replay passes.

Defect spans
~~~~~~~~~~~~

A defect span is a run of consecutive beats on each of which saturation,
thermal asperity or dropout is active. Loss of lock never forms a span. A
span records its first beat, its last beat and its kinds (saturation,
asperity and dropout, each set when that fault was active on a beat of the
span). Because a dropout is only known after its low beats, and the
baseline measure covers two beats, the first beat is moved back:

- to beat *n* - *T* + 1 when the span starts with a dropout raised on beat
  *n*,
- to beat *n* - 1 when it starts with an asperity raised on beat *n*,
- to the earlier of the two when both are raised on the same beat,

but never before beat 0 and never onto the previous span, so that it is at
least the beat after that span's last beat.

One defect can leave gaps of clean beats. The asperity measure hovers near
its thresholds while an asperity decays, and its fault can stay clear for
tens of beats before it rises again. A run that starts close to the
previous span is therefore merged into it. The merge distance *D*
(``FLT_SPAN_MERGE``) is a setting of its own, and ``FLT_HOLDOFF`` plays no
part in it. Let *P* be the previous span of the sector with last beat *L*
and kinds *K*, and let a new run of defect beats start on beat *n* with
first beat *f* (moved back as above). The run is merged into *P* when both
hold:

- *f* <= *L* + *D*, that is, the run starts on one of the *D* beats after
  *P* ends,
- at least one fault active on beat *n* is one of the kinds *K*.

A merged run extends *P*. Its last beat becomes the run's last beat, its
kinds become *K* together with every kind active on the run, and its first
beat stays. The next run is then compared with the extended span. A run
whose faults on beat *n* share no kind with *K* starts a new span even
within *D* beats (an asperity span followed by a saturation run, for
example). With *D* = 0 no run is merged. Live sectors and replay passes
both use the active ``FLT_SPAN_MERGE``, which has no alternate copy.

Spans are kept in order. The first four spans of a sector are recorded. A
fifth and every later span is dropped and the sector's span overflow is set.
A merged run is not a new span, so it never counts towards the four and
never sets the overflow. A run merged into a dropped span stays dropped.

The spans of a live sector, their count and its overflow belong to that
sector's own capture, whatever sectors follow it. The capture also records
whether the sector lost lock or never locked, by the rule given for
``BUF_STATUS.LOCK_LOST``. With the timing loop disabled timing recovery
never reports lock, so every captured sector then counts as never locked.
The spans of a replay pass are counted for its span overflow but not kept.

Spans in a replay pass
~~~~~~~~~~~~~~~~~~~~~~

In a replay pass with ``ALT_SPAN`` [0] set, every beat that the interpolator
marks as inside a recorded span, lead included, is flagged for erasure and
freezes the loops in ``ALT_SPAN`` [11:8] as a fault does, with the same
holdoff and counted at each loop's own stage.
Such a beat sets no fault kind. The detectors run on the replayed beats as
on a live sector.

Replay buffer and retry
-----------------------

The replay buffer keeps the raw ADC codes of one live sector so that it can be
run again with the alternate settings. It holds 5,120 beats, five beats to
each word of a single-port RAM. A capture records the beats as they enter the
front end, starting with the first beat of the sector as captured beat 0.
With every word it also records the live sampling phase, so that a retimed
pass can take the live loop's moves back out (see Live phase record).

After the sector's last beat the capture goes on writing the ADC beats of
the next ``CAPT_TAIL`` clocks, whatever they hold (gap or the first beats of
the next sector). These tail beats follow the sector's beats as captured
beats *N* to *N* + *T* - 1, where *N* is the number of sector beats and *T*
the tail length. A retimed pass reads them as look-ahead, because a slipped
capture can leave the last written symbols of the sector outside its gate
(see Pass length). A held pass never reads them. The tail is shorter than
``CAPT_TAIL`` only where it would wrap onto the capture's own first word,
so *N* + *T* plus the start slot (see Captures and overflow) never exceeds
5,120.

Its state and the rules for the commands follow.

.. list-table::
   :header-rows: 1
   :widths: 14 43 43

   * - State
     - Entered when
     - Leaves when
   * - Empty
     - reset
     - a capture starts
   * - Capturing
     - a live sector starts, ``CTRL.CAPTURE_EN`` is set, the buffer is
       neither locked nor replaying, and no other capture is in progress
     - the sector has ended and the status of the held sector has been
       posted (to Held, or Locked when a LOCK or REPLAY for its tag was
       accepted), the held sector locks (capture discarded), or the buffer
       fills (to Invalid)
   * - Held
     - a capture completes
     - a new capture completes (only after this sector's status is posted)
       or a later write, tail included, reaches its first word, or a LOCK,
       an accepted REPLAY or auto-lock when the sector's status is posted
       (to Locked)
   * - Locked
     - auto-lock, LOCK, or an accepted REPLAY
     - RELEASE, or with ``CTRL.AUTO_RELEASE`` the status of a pass that a
       read gate cut in the clock its last data beat left the framing stage
       (to Held)
   * - Replaying
     - a pending replay starts
     - the pass's last beat enters the front end (to Locked, or with
       ``CTRL.AUTO_RELEASE`` to Held, released in the clock before that beat
       enters), or a live read gate pre-empts it (to Locked, or with
       ``CTRL.AUTO_RELEASE`` to Held at the cut when the pass was complete
       before the clock the gate is sampled high)
   * - Invalid
     - the capture overflowed
     - a new capture starts

``BUF_STATUS.STATE`` shows Replaying in the Replaying state, then Capturing
while a capture runs (from the clock after its sector's first beat enters
the front end), then Locked, Held, Invalid and Empty. ``BUF_TAG`` is the tag
of the capture that is running, or else of the held sector, and in the
Invalid state of the sector held last (0 from reset).
``REPLAY_PENDING`` is set from an accepted REPLAY or auto-retry until the
pass starts, including while the REPLAY waits for its capture to complete,
and again from the posted status of a pass that a pre-emption cut short.
``BUF_STATUS.LOCK_LOST``, ``SPAN_OVERFLOW`` and ``SPAN_COUNT`` describe the
held sector and read 0 while no sector is held. ``LOCK_LOST`` is set when the
capture completes if timing recovery has declared loss of lock for this
sector by then or ``tr_lock`` is low in the clock its last beat enters the
front end. It is also set when the sector's status is posted if its
loss-of-lock fault kind is set or ``tr_lock`` was low in the clock that ends
its loss-of-lock window (see Sector fault status). A loss of lock declared
for an earlier sector never counts, although timing recovery still shows it
while the first beats of this sector enter the front end. The fault
detectors' span record of a sector arrives a few clocks after its last beat
and is kept by that sector's capture only, whether it is held by then or
still waiting as described under Captures and overflow. ``SPAN_COUNT``
shows it once the sector is held and the record has arrived, and
``SPAN_OVERFLOW`` is set when the sector's status is posted.

Commands
~~~~~~~~

Commands are written to ``BUF_CMD`` with an operation and a tag. A command
reaches the buffer, and acts, in the clock after the access phase of its
write, and the races that name the clock of a command mean that clock. Its
``BUF_ERR`` bits are set in the clock after the command reaches the buffer,
so a read that follows the write sees them. A command rejected with
``BUF_ERR.TAG`` or ``BUF_ERR.BUSY`` also sets the ``CMD_ERROR`` interrupt
status bit and counts in ``CNT_CMD_ERR``.

- LOCK and REPLAY are accepted only when the tag matches the sector being
  captured or the held sector. Otherwise they set ``BUF_ERR.TAG``. LOCK of
  a sector that is already locked is accepted and changes nothing.
- A REPLAY while another replay is pending or running sets ``BUF_ERR.BUSY``
  whatever its tag. A replay is running from its start until its pass has
  posted its status.
- An accepted REPLAY locks the buffer at once. During a capture it waits for
  the capture to complete.
- RELEASE while a replay is pending or running sets ``BUF_ERR.BUSY``.
  Otherwise it unlocks the held sector and withdraws a LOCK accepted for the
  capture that is running. Its tag is not checked.
- CANCEL withdraws a pending replay, or a REPLAY waiting for its capture,
  and leaves the buffer locked. With no replay pending it has no effect. A
  pass that was pre-empted is running, not pending, until its status is
  posted, so CANCEL does not act on it in that time.
- With ``CTRL.AUTO_RETRY`` set or not, a live sector whose faults or sync
  miss match ``FLT_AUTOLOCK`` is locked if it is still held. With
  ``CTRL.AUTO_RETRY`` set its replay is also made pending, unless a replay
  is already running.

Captures and overflow
~~~~~~~~~~~~~~~~~~~~~

- A capture starts at the word after the previous capture's last word,
  tail included, and wraps. The earlier sector stays held, and LOCK or
  REPLAY for its tag are accepted, until the new capture completes or a
  write reaches the earlier sector's first word.
- A live sector that starts while the tail of the sector before is written
  is captured by the usual rules. Its capture starts in the slot of the
  word that the tail has reached (its start slot, 0 otherwise), so the
  beats they share are written once and belong to both. The tail runs to
  its end whatever the later capture does.
- Auto-lock and auto-retry are decided when the sector's end leaves the
  framing stage, where its faults and sync result are known. With sectors of
  the specified length this comes before the next capture, which follows at
  the minimum gap, reaches the earlier sector's words.
- A capture whose last beat enters the front end before the held sector's
  status is posted does not complete yet. At the minimum gap this is a live
  sector shorter than about 70 beats, because a sector's status is posted
  up to *Q* = 78 clocks after its last beat enters the front end (see Pass
  duration) and the gap takes 8 of them. It stays Capturing, with its tag in
  ``BUF_TAG``, and the held sector stays held, so the held sector's auto-lock,
  LOCK or REPLAY still act on it. The capture completes in the clock that
  status is posted, unless the held sector locks then. A live sector that
  starts while such a capture waits is not captured.
- If the earlier sector locks while a later capture runs or waits, the later
  capture is discarded, and a LOCK or REPLAY accepted for it sets
  ``BUF_ERR.CANCELLED``.
- A capture overflows when its sector has a 5,121st beat, counted from slot
  0 of its first word (a sector with a start slot *s* overflows at beat
  5,121 - *s*). Every LOCK or REPLAY accepted for that capture is
  cancelled, the buffer becomes Invalid
  and unlocked, and ``BUF_ERR.OVERFLOW`` and the ``OVERFLOW`` interrupt
  status bit are set, with ``BUF_ERR.CANCELLED`` when a command was
  cancelled. The sector itself is processed live, and an overflowed capture
  writes no tail.

The tail does not change the state, the status queue or the commands.

- A capture is complete, and becomes Held or waits as described above, at
  its sector's last beat. Its tail is written after that, while the sector
  is held, locked or waiting. ``CTRL.CAPTURE_EN`` is sampled only when a
  capture starts, so clearing it does not stop a tail.
- A discarded capture loses its own tail, and the tail of the sector
  before runs to its end (beat *N* + *T* - 1). The word that a waiting
  capture is writing at the discard is dropped unless it holds a beat of
  that earlier tail. Such a word is closed with the beat of the discard
  clock, as is the open word of a running capture discarded after the
  earlier tail ended inside it. The beats of a closed word past the earlier
  tail are stale, and no pass reads them.
- A pending replay starts only once no tail is being written. The minimum
  gap, the drained rule and the status of the sector come later than the
  longest tail (31 clocks), so this never delays a pass.
- The tail beats are not part of the captured sector for the fault
  detectors, their spans or the sector status. A fault in a tail beat that
  lies in the next sector belongs to that sector, and one in the gap is seen
  by nothing. The tail beats of a
  capture are never flagged in its replay, and a retimed pass reaches them
  only through the interpolator's taps of its last beats.
- A reset clears the tail with the rest of the buffer state.

Replay passes
~~~~~~~~~~~~~

- A pending replay starts in the first clock in which it reads back
  pending, the data path is drained, ``read_gate`` is low, no commit is
  pending, no CANCEL reaches the buffer and the minimum gap is met.
  ``frc_pass_start`` is high in the clock after. A REPLAY that reaches the
  buffer in clock *w* reads back pending from clock *w* + 1, the earliest
  clock in which its pass can start.
- A pass reads the captured beats in order from captured beat 0 and offers
  them to the replay interpolator: the *N* sector beats in a held pass, and
  those and the *T* tail beats in a retimed pass. Its output enters the
  front end as a sector with the replay flag and the captured tag.
- The pass's timing mode is chosen when it starts from ``ALT_TR_MODE``: 0
  held, 1 retimed, 2 retimed if the captured sector lost lock or never
  locked and held otherwise. ``SECT_STATUS.RETIMED`` of the pass says which
  mode ran.
- The capture records its slew beat and live phases (see Live phase
  record) and the defect spans that the fault detectors recorded for the
  sector. All are given to the pass.
- The pass ends when the interpolator's last beat enters the front end. The
  minimum gap then holds before the next sector.
- A pass is complete, and its request is done, once its last data beat or
  its sync-miss status leaves the framing stage. ``REPLAY_DONE`` and
  ``CNT_REPLAY`` count complete passes and are updated with the pass's
  sector status.
- A read gate that rises during a pass pre-empts it. The pass stops reading
  the buffer, and its last beat is the one on ``itp_data`` in the clock the
  rising gate is sampled. When no beat had entered the front end yet, the
  pass closes instead with a one-beat sector of zero codes with no
  full-scale flag, which enters the front end in the clock in which a beat
  on ``itp_data`` would have. No fault detector judges it, so it
  sets no fault kind, span, erasure or freeze, and its status is not counted
  in ``CNT_FAULT``. The live sector starts after the minimum gap and reports
  a late start. If the pass was not yet complete, its status has
  ``SECT_STATUS.ABORT`` set, its request becomes pending again in the clock
  after that status is posted, and the pass runs again from captured beat 0.
  Until then the request is running, so ``REPLAY_PENDING`` is low. If the
  pass was complete, only its pad reads stop and nothing becomes pending.

Each accepted REPLAY therefore ends in exactly one complete pass of the
captured beats in order, or in a reported cancellation, and every partial
pass is marked with ``SECT_STATUS.ABORT`` and, if its output had started,
``dec_abort``.

Pass duration
~~~~~~~~~~~~~

Every pass that starts also ends, within a bound. A pass whose
``frc_pass_start`` is high in clock *c* posts its sector status, complete
or with ``ABORT`` set, by clock *c* + 3 + *N* + *X* + *Q*,
where *N* is the number of sector beats of the capture, without its tail
(at most 5,120, the size of the buffer).

- The first raw beat is offered in clock *c* + 3. The reader starts in
  clock *c* + 1, reads the first word, and loads it into its two-word
  prefetch in clock *c* + 2.
- A raw beat is offered in every clock after that. A word holds five beats
  and is read every five clocks, and the prefetch keeps the next word
  ready, so with one beat taken per clock the last raw beat is offered in
  clock *c* + 2 + *N*.
- *X* is the number of clocks from there to the pass's last beat on
  ``itp_data``: 5 in a held pass and 19 in a retimed pass. A held pass puts
  beat *N* - 1 out in clock *c* + *N* + 7. A retimed pass first takes 16
  raw beats, puts beat 0 out in clock *c* + 22 and beat *m* in clock
  *c* + 22 + *m*, and its last beat is beat *N* - 1 at the latest (see
  Pass length). Its tail beats are read only as far as it gets, and the
  reader stops with the pass.
- That beat enters the front end in the next clock, and the status reads
  back *Q* = 78 clocks after that (see Decoder stream). The beat passes the
  front end (2 clocks), the equalizer (4), the main detector (68) and
  framing (3), and the partial last beat of a short sector takes one clock
  more.

For a full buffer this is *c* + 5,206 in a held pass and *c* + 5,220 in a
retimed pass. A read gate that pre-empts the pass ends its stream in that
clock, so a pre-empted pass posts its status earlier.

Live phase record
~~~~~~~~~~~~~~~~~

The capture also records the phase at which the live loop sampled each
beat, so that a retimed pass can take the loop's moves back out. The buffer
takes the phase word from timing recovery and gives the record to the replay
interpolator with the raw beats.

.. list-table::
   :header-rows: 1
   :widths: 22 6 10 62

   * - Port (``crb_frc``)
     - Dir
     - Width
     - Description
   * - ``tr_slew_done``
     - in
     - 1
     - High for one clock, clock *S* of a live sector, in which the last
       step of its zero-phase-start move leaves ``phase_word`` (see Sector
       schedule). It marks the slew beat.
   * - ``tr_phase_word``
     - in
     - 7
     - The word on ``phase_word``, 1/128 UI per step.
   * - ``frc_slew_beat``
     - out
     - 13
     - Slew beat *b* of the held sector.
   * - ``frc_slew_live``
     - out
     - 16
     - Live phase ``v[b]`` of the slew beat.
   * - ``frc_raw_live``
     - out
     - 16
     - Live phase kept by the word of the raw beat, valid with
       ``frc_raw_valid``.

A live phase counter *u* (16 bits, 1/128 UI per step, modulo 2^16) unwraps
the word. In every clock it adds the difference of the word from the clock
before, taken modulo 128 and read as a signed 7-bit number. The word moves
by at most 16 steps per clock, so *u* follows it without error. *u* and the
remembered word are 0 in reset, and only differences of *u* carry meaning.

A word on ``phase_word`` in clock *c* is applied by the external
interpolator to the beat sampled from ``adc_data`` at the fourth rising edge
after the edge that set the word, and that beat enters the front end in
clock *c* + 5. The live phase ``v[k]`` of captured beat *k* that enters the
front end in clock *t* is therefore the value of *u* for the word of clock
*t* - 5.

The record holds:

- The slew beat *b*, the sector beat that entered the front end 5 clocks
  after ``tr_slew_done``. It is the first beat sampled with the word at the
  end of the zero-phase-start slew, so ``v[b]`` contains the whole live
  move. When no captured beat entered in that clock, *b* is 0.
- ``frc_slew_live``, which is ``v[b]`` (``v[0]`` when *b* was not found).
- One live phase per buffer word, in bits [255:240] above the five beats.
  Word *w* of the capture, counted from its first word, keeps ``v`` of its
  slot 2 beat (captured beat 5 *w* + 2 - *s* for start slot *s*), or of the
  last beat written to it when the writes end before slot 2. The word that
  holds the slew beat in slot 3 or 4 keeps ``v[b]`` instead, because its
  slot 2 beat may have been sampled during the live slew. Tail beats are
  recorded like sector beats, so the record covers the tail.
- A capture with start slot 3 or 4 shares its first word with the tail of
  the sector before, and that word keeps ``v`` of a beat two or one clocks
  ahead of captured beat 0. Its targets are 0 unless *b* is 0 (see
  De-rotation).

In a pass, ``frc_raw_live`` carries the value kept by the word of the beat
on ``frc_raw_beat``, so it is the same for the beats of one word.
``frc_slew_beat`` and ``frc_slew_live`` are set when a capture completes and
do not change during a pass. Both are 0 from reset until the first capture
completes.

Frequency seed
~~~~~~~~~~~~~~

Timing recovery offers the live loop's frequency once in a live sector, and
the capture keeps it for a retimed pass of that sector, which starts its
integrator from it (see Timing recovery).

.. list-table::
   :header-rows: 1
   :widths: 22 6 10 62

   * - Port (``crb_frc``)
     - Dir
     - Width
     - Description
   * - ``tr_seed_take``
     - in
     - 1
     - The frequency on ``tr_freq`` is offered as a seed in this clock.
   * - ``tr_freq``
     - in
     - 20
     - Frequency *F* of the timing loop.
   * - ``frc_freq_seed``
     - out
     - 20
     - Seed kept by the held sector.
   * - ``frc_freq_seed_valid``
     - out
     - 1
     - The held sector has a seed.

Timing recovery sees a sector a few clocks after it enters the front end
and can offer its seed after the sector's last beat. A take in a clock in
which ``tr_seed_take`` is high therefore belongs to the latest live sector
if that sector's first beat entered the front end at least 8 clocks
earlier, and to the live sector before it otherwise. The seed of a
captured sector is ``tr_freq`` of the last take that belongs to it, taken
while its capture is in progress (waiting included) or, after the capture
has completed, while the sector is held. ``frc_freq_seed_valid`` is set when
the held sector has a seed. Both outputs are 0 from reset until the first
capture completes, and they change only when a capture completes or a late
take of the held sector comes. They do not change during a pass, because
takes come only in live sectors and a pass starts only once its sector has
drained.

Replay interpolator
-------------------

A replay pass reaches the front end through the replay interpolator
(``crb_itp``). It reads the raw codes of the captured sector in order and
produces one beat of eight replayed samples per clock, each an 8-tap
polyphase interpolation of the raw codes in quarter codes. In a held pass
the interpolator sits at phase 0 and reproduces the captured codes exactly.
In a retimed pass the timing loop steers its phase (``tr_itp_phase``), and
each output beat consumes seven, eight or nine raw samples as the phase
wraps. Live samples do not pass through it.

A retimed pass also takes out the moves that the live loop made to
``phase_word`` after the slew beat of the captured sector. The replay buffer
gives the live phase recorded with each raw beat, and the interpolator
subtracts a slew-limited copy of it from the loop's phase (de-rotation). The
live zero-phase-start move, which is complete at the slew beat, stays in the
samples, so the retimed loop measures and removes it itself.

Interpolator ports
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 6 10 62

   * - Port
     - Dir
     - Width
     - Description
   * - ``frc_raw_valid``
     - in
     - 1
     - A raw beat is offered.
   * - ``frc_raw_data``
     - in
     - 48
     - Eight raw ADC codes of the beat, lane 0 in bits [5:0].
   * - ``frc_raw_beat``
     - in
     - 13
     - Captured beat index of the beat, 0 for the first beat of the sector.
   * - ``frc_raw_last``
     - in
     - 1
     - The beat is the last beat the pass reads.
   * - ``frc_sect_beats``
     - in
     - 13
     - Number of sector beats *N* of the capture, without its tail.
   * - ``frc_raw_live``
     - in
     - 16
     - Recorded live phase of the beat, unwrapped, 1/128 UI per step.
   * - ``itp_raw_ready``
     - out
     - 1
     - A raw beat is taken in a clock where ``frc_raw_valid`` and
       ``itp_raw_ready`` are both high.
   * - ``frc_pass_start``
     - in
     - 1
     - One-clock pulse that starts a pass.
   * - ``frc_pass_retimed``
     - in
     - 1
     - The pass is retimed. Sampled with ``frc_pass_start``.
   * - ``frc_pass_abort``
     - in
     - 1
     - One-clock pulse that ends the pass at once.
   * - ``frc_span_first``, ``frc_span_last``
     - in
     - 4 x 13
     - First and last captured beat of each recorded span, span *i* in bits
       [13 *i* + 12 : 13 *i*].
   * - ``frc_span_valid``
     - in
     - 4
     - Span *i* is recorded.
   * - ``regs_alt_span``
     - in
     - 12
     - Active ``ALT_SPAN`` (enable in bit 0, lead in bits [7:4]).
   * - ``frc_slew_beat``
     - in
     - 13
     - Recorded slew beat of the captured sector.
   * - ``frc_slew_live``
     - in
     - 16
     - Recorded live phase of the slew beat.
   * - ``tr_itp_phase``
     - in
     - 7
     - Phase from the timing loop, 1/128 UI per step, modulo 1 UI.
   * - ``itp_valid``, ``itp_sos``, ``itp_eos``
     - out
     - 1 each
     - Output beat, first beat and last beat of the pass.
   * - ``itp_data``
     - out
     - 64
     - Eight replayed samples, 8-bit signed quarter codes, lane 0 in bits
       [7:0].
   * - ``itp_fullscale``
     - out
     - 8
     - Per lane, the nearest raw code is full scale (-32 or +31).
   * - ``itp_span``
     - out
     - 1
     - The beat lies inside a recorded span, lead included.

Every output is registered. The span inputs, ``regs_alt_span``,
``frc_pass_retimed``, ``frc_sect_beats``, ``frc_slew_beat`` and
``frc_slew_live`` must not change during a pass.

Sample indexing and phase
~~~~~~~~~~~~~~~~~~~~~~~~~

A pass reads *M* captured beats: the *N* sector beats in a held pass, and
those and the *T* tail beats (*M* = *N* + *T*) in a retimed pass. The raw
samples are numbered ``r[n]`` for 0 <= *n* < 8 *M*, where ``r[8k + l]`` is
lane *l* of captured beat *k*. A sample outside that range reads as 0.

The output beats of a pass are numbered *m* = 0, 1, ... Beat *m* has a phase
``phi[m]`` (7 bits). In a retimed pass

- ``phi[m] = (h[m] - a[m]) mod 128``,

where ``h[m]`` is the value of ``tr_itp_phase`` in the clock three clocks
before the clock in which beat *m* is on ``itp_data`` and ``a[m]`` is the
de-rotation of the beat (see De-rotation). In a held pass ``phi[m]`` is 0 for
every beat, and ``frc_raw_live``, ``frc_slew_beat`` and ``frc_slew_live`` are
ignored. One phase applies to all eight lanes of a beat. A larger phase
samples later.

The slip of a beat tells whether the phase wrapped since the previous beat.
``s[0]`` = 0, and for *m* >= 1, with
``delta = ((phi[m] - phi[m-1] + 64) mod 128) - 64``:

- ``s[m]`` = +1 when ``phi[m-1] + delta >= 128`` (wrapped forward),
- ``s[m]`` = -1 when ``phi[m-1] + delta < 0`` (wrapped back),
- ``s[m]`` = 0 otherwise.

``tr_itp_phase`` must move by less than 32 steps per clock. Because
``a[m]`` moves by at most 16 steps per beat, ``phi`` then moves by less than
48 steps per beat, so ``delta`` is the true move and a beat slips at most
once. The base sample of beat *m* is ``b[m] = 8m + D[m]``, where ``D[m]`` is
the sum of ``s[0]`` to ``s[m]``. Beat *m* therefore starts 7, 8 or 9 samples
after beat *m* - 1.

De-rotation
~~~~~~~~~~~

All de-rotation values are 16-bit two's complement in steps of 1/128 UI and
wrap modulo 2^16. With ``v[k]`` the value of ``frc_raw_live`` offered with
captured beat *k*, the target of captured beat *k* is

- ``e[k] = v[k] - frc_slew_live`` for *k* >= ``frc_slew_beat``,
- ``e[k] = 0`` for *k* < ``frc_slew_beat``.

Output beat *m* follows the target of the captured beat *q* that holds raw
sample ``b[m-2] + 8``, which was read two beats earlier:

- ``t[m] = e[q]`` with ``q = (b[m-2] >> 3) + 1`` for *m* >= 2, and
  ``t[m] = 0`` for *m* = 0 and 1,
- ``a[m] = a[m-1] + clamp(t[m] - a[m-1], -CRB_DEROT_SLEW, +CRB_DEROT_SLEW)``
  with ``a[-1] = 0`` and ``CRB_DEROT_SLEW`` = 16, where the difference
  ``t[m] - a[m-1]`` is taken modulo 2^16 and read as signed before the clamp.

``a[m]`` is formed in the clock before the one in which ``h[m]`` is taken
(clock *t* + *m* in the terms of Handshake and timing), from raw beats
already taken, and no input of that clock changes it. ``a[m]`` restarts from
0 at every ``frc_pass_start``.

A larger ``phase_word`` samples later at the ADC and a larger ``phi`` reads
later in the raw stream, so a live move of +*x* steps after the slew beat
raises ``e`` by *x* and is taken out by reading *x* steps earlier.

Interpolation
~~~~~~~~~~~~~

Lane *l* of beat *m* is the interpolated value at instant
``n + p/32`` with ``n = b[m] + l`` and table row ``p = phi[m] >> 2``
(the phase truncated to 1/32 UI):

- ``sum = c[p][0]*r[n-3] + c[p][1]*r[n-2] + ... + c[p][7]*r[n+4]``,
  exact,
- ``y = sat8((sum + 32) >> 6)``, clipped to [-128, 127].

The coefficients ``c[p][j]`` are 10-bit signed with 8 fraction bits (256 is
1.0). They form a constant table of 32 rows of 8 taps, a Kaiser-windowed
sinc (half-width 4.0 samples, shape 4.0) with each row scaled to a DC gain
of exactly 256 after rounding. The shape keeps the delay of every row
within 0.004 UI of *p*/32 up to 0.625 of the Nyquist frequency, the band
that the equalizer boosts and the Mueller-Muller detector weights, at the
cost of more error at low frequencies (0.58 codes RMS on a PW50 2.0
read-back). A retimed pass at a frequency offset turns through every row
once per raw-sample slip, and a shape of 10.0 (0.036 UI there) made the
retimed phase swing by 0.13 UI at 500 ppm. The table is the generated include
``rtl/include/crb_itp_coef.vh``, in which ``c[p][j]`` is the 10-bit field
at bit ``(8p + j) * 10`` of ``CRB_ITP_COEF``. Its generator is
``dv/model/itp_coef.py``. Row 0 is the unit impulse ``c[0][3]`` = 256, so
``y = 4*r[n]`` at phase 0, which is the live code with zero fraction bits.

Lane *l* of ``itp_fullscale`` is set when the nearest raw code,
``r[n]`` for *p* < 16 and ``r[n + 1]`` for *p* >= 16, is -32 or +31.

Recorded spans
~~~~~~~~~~~~~~

Beat *m* covers the captured beats ``q0 = b[m] >> 3`` to
``q1 = (b[m] + 7) >> 3``. With lead *L* (``ALT_SPAN`` bits [7:4]),
``itp_span`` is set on beat *m* when ``ALT_SPAN`` bit 0 is set and, for some
span *i* with its valid bit set, ``q0 <= last[i]`` and
``q1 + L >= first[i]``. A span is thus applied from *L* captured beats ahead
of its first beat to its last beat, whatever the slips. Spans are expected
with ``first[i] <= last[i]``.

Pass length
~~~~~~~~~~~

A pass has *N* output beats, the number a live pass of the sector gives, so
a replay delivers the same bytes and framing. Only a retimed pass that runs
out of raw beats has fewer.

- A held pass reads only the sector beats. ``itp_eos`` is on beat *N* - 1,
  the beat made from the raw beat that carried ``frc_raw_last``.
- A retimed pass ends with beat *N* - 1, which carries ``itp_eos``, unless
  the next beat could no longer be formed from the raw beats read. It then
  ends early, with the first beat *m* with ``8m + D[m] + 20 >= 8M``.

Beat *N* - 1 of a retimed pass is formed when the early end does not come
by beat *N* - 2, that is when ``D[N - 2] + 4 < 8T``. A pass that slips
forward reads past the sector's beats, because a capture that slipped
against the disk leaves the last written symbols of the sector outside its
gate, and it finds them in the tail. A pass that slips back uses fewer raw
samples than its sector holds and needs no tail. With the slip bound of 81.2
samples (see Slip bound), 11 tail beats are the fewest that always give
*N* beats, and the reset value of ``CAPT_TAIL`` (12) leaves one beat of
margin.

Where the tail is shorter, because ``CAPT_TAIL`` is smaller or the capture
reaches the end of the buffer, a retimed pass with a forward slip *D* near
its end has ``floor((D + 12 - 8T) / 8)`` beats fewer than *N* when that is
positive (one beat fewer at *T* = 0 and no slip). Where the missing beats
reach the data, the sector is short at the framing stage
(``SECT_STATUS.SHORT``), with the missing bits erased. A sector with 5,120
beats has no tail.

``itp_sos`` is on beat 0. ``itp_valid`` is high in every clock from beat 0
to the last beat and low outside a pass.

Handshake and timing
~~~~~~~~~~~~~~~~~~~~

``frc_pass_start`` clears the interpolator and starts a pass.
``itp_raw_ready`` rises in the next clock. The interpolator holds up to 16
raw beats ahead of the beats in use and drops ``itp_raw_ready`` while that
buffer is full. It is low at reset, outside a pass and from the clock after
the beat with ``frc_raw_last`` is taken.

Let *K* be 2 for a held pass and 16 for a retimed one. If the *K*-th raw
beat of the pass, or the last raw beat if that comes first, is taken in
clock *t*, beat 0 is on ``itp_data`` in clock *t* + 4 and beat *m* in clock
*t* + 4 + *m*. The phase of beat *m* is therefore ``tr_itp_phase`` in clock
*t* + 1 + *m*, and its de-rotation is formed in clock *t* + *m*. The phase in
earlier clocks has no effect.

From the first raw beat of a pass to its last, the replay buffer must offer
a beat (``frc_raw_valid`` high) in every clock in which ``itp_raw_ready``
is high. A beat needed and not yet taken reads as zeros and the output of
that pass is then invalid. With that supply the buffer headroom covers any
backward slip and a net forward slip ``D[m]`` of up to 90 samples, which is
about 2,200 ppm over the longest sector.

Slip bound
~~~~~~~~~~

A retimed pass fills the interpolator's 16 raw beats before beat 0, and from
then on the replay buffer refills one beat per clock while each output beat
uses one. Every eight samples of net forward slip use one raw beat more than
arrived, and the headroom covers 90 samples of it. A backward slip needs no
headroom. The same forward slip is what the capture tail must cover at the
end of the pass, which 11 tail beats do (see Pass length). The net slip
follows ``phi[m] = h[m] - a[m]``, so it is bounded by the moves of the
retimed loop's phase and of the de-rotation. In steps of 1/128 sample, for
the longest pass (5,120 captured beats, tail included, and 5,120 output
beats):

.. list-table::
   :header-rows: 1
   :widths: 28 56 16

   * - Source
     - Largest move
     - Steps
   * - Retimed integrator
     - *F* stays within 83,886 units of 2^-16 steps and enters *A* once per
       clock: 5,120 x 83,886 / 65,536.
     - 6,553.6
   * - Retimed proportional path
     - Every error adds ``e >> kp`` to *A* and ``e >> ki`` to *F*, and the
       first is 2^(*ki* - *kp*) times the second plus less than
       2^(*ki* - *kp*) units. While *F* stays inside its limit, the moves of
       one gain set add up to 2^(*ki* - *kp*) times the change of *F*, at
       most 2 x 83,886. With the reset alternate gains (2^8 in acquisition,
       2^6 in tracking): (256 + 64) x 2 x 83,886 / 65,536, plus the
       rounding of 48 acquisition errors (``TR_SWITCH`` 0x180) and 5,120
       tracking errors, (48 x 255 + 5,120 x 63) / 65,536.
     - 824.3
   * - Zero-phase start of the pass
     - Half a UI.
     - 64
   * - De-rotation
     - ``a[m]`` follows the live word's move after the slew beat. A live
       loop inside its limit of 33,554 moves the word by at most
       5,120 x 33,554 / 65,536 through its integrator and, as above,
       (256 + 64) x 2 x 33,554 / 65,536 + 5.1 through its proportional path
       with the reset gains.
     - 2,954.2
   * - Total
     - 81.2 samples either way, 8.8 below the headroom.
     - 10,396.1

The bound holds while neither integrator is held at its limit by errors of
one sign. We expect that for offsets inside the two ranges (500 ppm live,
1,250 ppm retimed), but a transient at the limit is not excluded by it. A
live loop held at its limit, by a disk offset beyond 500 ppm, can move the
word further through its proportional path. A
retimed pass of such a capture stays inside the headroom while the live
word moves by less than 4,078 steps (31.9 samples, about 780 ppm of the
longest pass) after the slew beat.

``frc_pass_abort`` empties the interpolator at once. ``itp_valid`` is low
from the next clock until beat 0 of a later pass, a raw beat taken in the
abort clock is dropped, and ``itp_raw_ready`` stays low until the next
``frc_pass_start``. A ``frc_pass_start`` during a pass abandons that pass in
the same way before starting the new one.

Register map
------------

Addresses are byte offsets. Access types are RO (read only), RW, W (write,
reads 0), W1C (write one to clear) and RWS (read-write shadow, copied to the
active set by ``COMMIT``). Every register not listed is unmapped.

Control and status
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 18 8 12 52

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x43524231
     - Block identifier.
   * - 0x004
     - ``CTRL``
     - RW
     - 0x1
     - [0] ``CAPTURE_EN``, [1] ``AUTO_RETRY``, [2] ``AUTO_RELEASE``. Takes
       effect at once.
   * - 0x008
     - ``COMMIT``
     - RW
     - 0
     - Write [0] = 1 requests a commit. Read [0] is ``COMMIT_PENDING``.
       A commit after an ``EQ_COEF`` write also reloads the adapted
       coefficients at the next sector start (see Equalizer).
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x2
     - [0] ``COMMIT_PENDING``, [1] ``DRAINED``, [2] ``IN_SECTOR`` (a live read
       gate sector is entering), [3] ``REPLAY_PENDING``, [4] ``REPLAYING``
       (the buffer is in the Replaying state),
       [15:8] ``NEXT_TAG`` (the tag the next live sector gets, with the tag
       of a locked held sector already skipped).
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``SECTOR_DONE``, [1] ``SYNC_MISS``, [2] ``SHORT_SECTOR``,
       [3] ``LATE_START``, [4] ``FAULT``, [5] ``CMD_ERROR``, [6] ``OVERFLOW``,
       [7] ``REPLAY_DONE``, [8] ``LOCK_LOST``. ``SECTOR_DONE`` is set when
       any sector status is posted, and ``SYNC_MISS``, ``SHORT_SECTOR``,
       ``FAULT`` and ``LOCK_LOST`` when the posted status has a sync miss, a
       short sector, a fault as ``CNT_FAULT`` counts it, or the loss-of-lock
       fault kind.
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``.
   * - 0x018
     - ``BUF_CMD``
     - W
     - 0
     - [2:0] ``OP`` (1 LOCK, 2 REPLAY, 3 RELEASE, 4 CANCEL, others no
       effect), [15:8] ``TAG``. Acts when byte 0 is written.
   * - 0x01C
     - ``BUF_STATUS``
     - RO
     - 0
     - [2:0] ``STATE`` (0 Empty, 1 Capturing, 2 Held, 3 Locked,
       4 Replaying, 5 Invalid), [3] ``REPLAY_PENDING``, [15:8] ``BUF_TAG``
       (tag of the captured sector), [16] ``LOCK_LOST`` (the captured sector
       lost timing lock or never locked), [17] ``SPAN_OVERFLOW`` (it had
       more than four defect spans), [20:18] ``SPAN_COUNT`` (defect spans
       recorded for it, 0 to 4).
   * - 0x020
     - ``BUF_ERR``
     - W1C
     - 0
     - [0] ``TAG`` (tag mismatch), [1] ``BUSY`` (REPLAY or RELEASE with a
       replay pending or running), [2] ``OVERFLOW``, [3] ``CANCELLED``
       (an accepted command was cancelled by overflow).
   * - 0x024
     - ``SECT_STATUS``
     - RO
     - 0
     - Last completed sector: [7:0] ``TAG``, [8] ``SYNC_FOUND``,
       [9] ``SYNC_MISS``, [10] ``SHORT``, [11] ``LATE``, [12] ``REPLAY``,
       [13] ``FAULT`` (any beat flagged), [14] ``LOCKED`` (the sector's own
       ``tr_lock``, taken in the clock after its last beat is at the
       front-end output, so a sector that follows does not change it),
       [15] ``ABORT`` (a pre-empted replay pass), [19:16] fault kinds
       (saturation, thermal asperity, dropout, loss of lock),
       [20] ``SPAN_OVERFLOW`` (more than four defect spans, the fifth and
       later not recorded), [21] ``RETIMED`` (a replay pass that ran in
       retimed timing mode).
   * - 0x028
     - ``SECT_SYNC_POS``
     - RO
     - 0
     - [15:0] sync position *m* of the last completed sector, 0 when no
       mark was found.
   * - 0x02C
     - ``SECT_BYTES``
     - RO
     - 0
     - [12:0] bytes delivered for the last completed sector.
   * - 0x030
     - ``CNT_SECTORS``
     - RO
     - 0
     - Posted sector statuses, replay passes and pre-empted passes
       included, 32-bit, wraps.
   * - 0x034
     - ``CNT_SYNC_MISS``
     - RO
     - 0
     - Sectors with sync miss.
   * - 0x038
     - ``CNT_SHORT``
     - RO
     - 0
     - Short sectors.
   * - 0x03C
     - ``CNT_LATE_START``
     - RO
     - 0
     - Late starts, including gates that started no sector.
   * - 0x040
     - ``CNT_FAULT``
     - RO
     - 0
     - Posted sector statuses with ``SECT_STATUS.FAULT`` set, replay passes
       included. A sector has a fault when at least one of its beats is
       flagged (see Response), so a fault kind whose erase bit is clear in
       ``FLT_MASK`` does not count, and a replay pass flagged only by its
       recorded spans does.
   * - 0x044
     - ``CNT_REPLAY``
     - RO
     - 0
     - Completed replay passes.
   * - 0x048
     - ``CNT_CMD_ERR``
     - RO
     - 0
     - Clocks with a rejected buffer command.
   * - 0x060
     - ``RB_GAIN``
     - RO
     - 0x100
     - Live front-end gain, [9:0].
   * - 0x064
     - ``RB_FREQ``
     - RO
     - 0
     - Live timing frequency, [19:0] signed.
   * - 0x068
     - ``RB_PHASE``
     - RO
     - 0
     - Live phase accumulator, [22:0] (7 integer, 16 fraction bits).
   * - 0x06C
     - ``RB_BASELINE``
     - RO
     - 0
     - Live baseline estimate, [9:0] signed quarter codes.
   * - 0x080 + 4k
     - ``RB_COEF0`` .. ``RB_COEF9``
     - RO
     - 102 at k = 3, else 0
     - Live equalizer coefficient *k*, [9:0] signed.

Datapath settings
~~~~~~~~~~~~~~~~~

All of these are RWS. Fields marked *alt* have an alternate copy that a
replay pass uses.

.. list-table::
   :header-rows: 1
   :widths: 10 18 14 58

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x100
     - ``FE_GAIN``
     - 0x100
     - [9:0] digital gain, unsigned, 8 fraction bits. *alt*
   * - 0x104
     - ``FE_OFFSET``
     - 0
     - [9:0] offset, signed quarter codes. *alt*
   * - 0x108
     - ``FE_AGC``
     - 0x8
     - [4:0] gain-loop step shift, [8] enable. *alt*
   * - 0x10C
     - ``FE_BLW``
     - 0x8
     - [4:0] baseline-loop step shift, [8] enable. *alt*
   * - 0x140 + 4k
     - ``EQ_COEF0`` .. ``EQ_COEF9``
     - 102 at k = 3, else 0
     - [9:0] FIR coefficient *k*, signed, 8 fraction bits.
   * - 0x168
     - ``EQ_TARGET``
     - 0x00FD0D20
     - [7:0] f0, [15:8] f1, [23:16] f2, [31:24] f3, signed.
   * - 0x16C
     - ``EQ_LMS``
     - 0x8
     - [3:0] LMS step shift, [4] enable, [5] coefficient source (0 table,
       1 last adapted values, except at the first sector start after a
       committed ``EQ_COEF`` write, which loads the table). *alt*
   * - 0x170
     - ``EQ_ADAPT_MASK``
     - 0x3F7
     - [9:0] taps that adapt. *alt*
   * - 0x174
     - ``ADAPT_START``
     - 0x180
     - [10:0] first symbol of a sector whose error beat adapts the gain,
       baseline and LMS loops.
   * - 0x180
     - ``TR_CTRL``
     - 0
     - [0] ``LOOP_EN`` enables the detectors, the loop and the lock
       detector. [1] ``ZPS_EN`` enables the zero-phase-start move.
   * - 0x184
     - ``TR_PHASE``
     - 0
     - [6:0] phase loaded into the accumulator at a live sector start while
       ``LOOP_EN`` and ``ZPS_EN`` are both 0 (see Phase word and loop
       arithmetic).
   * - 0x188
     - ``TR_FREQ``
     - 0
     - [19:0] frequency, signed, 2^-16 steps per clock. The loop starts
       every live sector from it.
   * - 0x18C
     - ``TR_GAIN_ACQ``
     - 0x0C04
     - [4:0] proportional shift *kp*, [12:8] integral shift *ki*, for
       acquisition errors.
   * - 0x190
     - ``TR_GAIN_TRK``
     - 0x0D07
     - [4:0] proportional shift *kp*, [12:8] integral shift *ki*, for
       tracking errors.
   * - 0x194
     - ``TR_SWITCH``
     - 0x180
     - [10:0] symbol of the sector at which tracking takes over from
       acquisition. It must not exceed the preamble length.
   * - 0x198
     - ``TR_ZPS_TARGET``
     - 0
     - [6:0] target preamble phase in steps, as Zero-phase start defines
       it. Also the acquisition detector's target.
   * - 0x19C
     - ``TR_LOCK``
     - 0x00200400
     - [15:0] lock threshold on *M* in 2^-12 UI, [23:16] count of
       consecutive errors for lock. Twice that count (2 x
       ``TR_LOCK[23:16]``) is also the arming count of the threshold and
       swing rules of loss of lock (see Lock and loss of lock).
   * - 0x1C0
     - ``VIT_MASK``
     - 0xFFFF
     - [15:0] branch enables.
   * - 0x1C4
     - ``VIT_CTRL``
     - 0x4
     - [2:0] ``VIT_BM_SHIFT``.
   * - 0x1D0
     - ``SYNC_PATTERN``
     - 0xDDE14975
     - [31:0] pattern, bit 0 first.
   * - 0x1D4
     - ``SYNC_CTRL``
     - 0x220
     - [5:0] ``SYNC_LEN`` (1 to 32), [10:8] ``SYNC_TOL`` (*alt*).
   * - 0x1D8
     - ``SYNC_WIN_START``
     - 0
     - [15:0] first symbol of the search window.
   * - 0x1DC
     - ``SYNC_WIN_LEN``
     - 0x800
     - [15:0] window length in symbols.
   * - 0x1E0
     - ``SECTOR_BYTES``
     - 0x1000
     - [12:0] sector length in bytes.
   * - 0x1E4
     - ``ERASE_GUARD``
     - 0x2
     - [3:0] erasure guard in beats. *alt*
   * - 0x1E8
     - ``CAPT_TAIL``
     - 0xC
     - [4:0] capture tail in beats (0 to 31, 0 writes none), see Replay
       buffer and retry.
   * - 0x200
     - ``FLT_SAT``
     - 0x1008
     - [7:0] full-scale count (0 disables), [15:8] window in beats (0
       acts as 1).
   * - 0x204
     - ``FLT_TA``
     - 0x00C80190
     - [9:0] set threshold, [25:16] clear threshold, both signed
       (baseline measure). *alt*
   * - 0x208
     - ``FLT_DROP``
     - 0x00100008
     - [9:0] envelope threshold, unsigned, [23:16] time in beats (0
       acts as 1).
   * - 0x20C
     - ``FLT_LOL``
     - 0x01000400
     - [15:0] loss-of-lock threshold on *M* during tracking (0xFFFF keeps
       both rules on tracking errors off), [31:16] acquisition limit, the
       beat index by which the sector must be locked (see Lock and loss of
       lock).
   * - 0x210
     - ``FLT_MASK``
     - 0x1E1F1F1F
     - Per fault a 5-bit mask (freeze timing, LMS, gain, baseline, erase):
       [4:0] saturation, [12:8] thermal asperity, [20:16] dropout,
       [28:24] loss of lock.
   * - 0x214
     - ``FLT_HOLDOFF``
     - 0x8
     - [7:0] release holdoff in fault-free beats.
   * - 0x218
     - ``FLT_AUTOLOCK``
     - 0x1E
     - [4:0] auto-lock mask (saturation, thermal asperity, dropout, loss of
       lock, sync miss).
   * - 0x21C
     - ``FLT_TA_COMP``
     - 0x1
     - [0] thermal-asperity mode of the baseline loop during an asperity
       fault. *alt*
   * - 0x220
     - ``FLT_SPAN_MERGE``
     - 0x28
     - [7:0] span merge distance in beats (see Defect spans).

The alternate copies are at 0x280 onward, in this order: ``ALT_FE_GAIN``
(0x280), ``ALT_FE_OFFSET`` (0x284), ``ALT_FE_AGC`` (0x288), ``ALT_FE_BLW``
(0x28C), ``ALT_FLT_TA`` (0x290), ``ALT_FLT_TA_COMP`` (0x294), ``ALT_EQ_LMS``
(0x298), ``ALT_EQ_ADAPT_MASK`` (0x29C), ``ALT_SYNC_TOL`` (0x2A0, [2:0]) and
``ALT_ERASE_GUARD`` (0x2A4). Each has the fields and reset value of its
normal copy.

The replay timing settings follow them. They are RWS too and are used only
by replay passes.

.. list-table::
   :header-rows: 1
   :widths: 10 18 14 58

   * - Offset
     - Name
     - Reset
     - Fields
   * - 0x2A8
     - ``ALT_TR_MODE``
     - 0x2
     - [1:0] timing mode of a replay pass: 0 held, 1 retimed, 2 automatic
       (retimed if the captured sector lost lock or never locked, held
       otherwise). A write of 3 stores 2.
   * - 0x2AC
     - ``ALT_TR_GAIN_ACQ``
     - 0x0C04
     - As ``TR_GAIN_ACQ``, for the acquisition errors of a retimed pass.
   * - 0x2B0
     - ``ALT_TR_GAIN_TRK``
     - 0x0D07
     - As ``TR_GAIN_TRK``, for the tracking errors of a retimed pass.
   * - 0x2B4
     - ``ALT_SPAN``
     - 0xF21
     - [0] ``SPAN_EN`` (apply the recorded defect spans), [7:4]
       ``SPAN_LEAD`` (beats before each span), [11:8] ``SPAN_FREEZE`` (loops
       frozen inside a span: [8] timing, [9] LMS, [10] gain, [11] baseline).

Tentative detector tables
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Offset
     - Name
     - Fields
   * - 0x400 + 0x20p
     - ``FDTS_PLANE_TRIT``
     - [1:0] d0, [3:2] d1, [5:4] d2 (01 = +1, 11 = -1, 00 = 0, 10 acts
       as 0 and reads back as 10)
   * - 0x404 + 0x20p
     - ``FDTS_PLANE_BASE``
     - [19:0] base threshold, signed quarter units
   * - 0x408 + 0x20p
     - ``FDTS_PLANE_FB0``
     - [19:0] coefficient for x(n-3), signed quarter units
   * - 0x40C + 0x20p
     - ``FDTS_PLANE_FB1``
     - [19:0] coefficient for x(n-4)
   * - 0x410 + 0x20p
     - ``FDTS_PLANE_FB2``
     - [19:0] coefficient for x(n-5)
   * - 0x600 + 0x8t
     - ``FDTS_MAP_CODE``
     - [2p+1:2p] code of plane *p* in term *t*
   * - 0x604 + 0x8t
     - ``FDTS_MAP_CTX``
     - [7:0] context enable of term *t*

Plane *p* runs from 0 to 15 and term *t* from 0 to 7. Offsets 0x414 to
0x41C of each plane block are unmapped. The reset values are the generated
default tables.

Races and their outcomes
------------------------

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - Case
     - Outcome
   * - Table write with the read gate high
     - Shadow only. The sector in flight is unchanged.
   * - ``COMMIT`` and a read gate rise in the same drained clock
     - Commit first. The new sector uses the new settings.
   * - ``COMMIT`` and a pending replay at drained
     - Commit first. The replay starts on a later clock and uses the
       committed settings, its timing mode and span settings included.
   * - ``COMMIT`` written in the clock the first beat of a live sector is
       sampled, or in the clock a pending replay starts
     - The request is pending from the next clock, so the sector or pass
       keeps the settings active before it, and the copy waits until it has
       left the data path.
   * - ``COMMIT`` written while a replay pass runs
     - The commit waits until the pass has left the data path. The pass
       keeps the settings that were active when it started.
   * - Write to ``ALT_TR_MODE``, ``ALT_TR_GAIN_ACQ``, ``ALT_TR_GAIN_TRK``
       or ``ALT_SPAN`` with the read gate high or during a replay pass
     - Shadow only. The sector or pass in flight is unchanged.
   * - ``COMMIT`` between a pre-emption and the rerun of the pass
     - The rerun uses the committed settings, and automatic mode is decided
       again when it starts.
   * - Read gate high in the clock a pending replay would start
     - The replay does not start. The live sector runs.
   * - Read gate rise during a replay
     - The replay is pre-empted. Its status has ``SECT_STATUS.ABORT`` set,
       its stream ends with ``dec_abort`` if its output had started, and its
       request is pending again from the clock after that status is posted.
       The live sector starts after the gap.
   * - Read gate rise in the clock the pass's last data beat leaves the
       framing stage
     - The pass is complete. The pad reads stop and nothing stays pending.
   * - Read gate rise after a replay pass has completed but while pad beats
       are being read
     - The pad reads stop and nothing stays pending. The live sector starts
       after the gap.
   * - Read gate rise inside the minimum gap
     - The live sector starts when the gap ends, with a late start.
   * - REPLAY or LOCK with a tag that is neither held nor capturing
     - Rejected with ``BUF_ERR.TAG``.
   * - REPLAY with a replay pending or running, RELEASE with a replay pending
       or running
     - Rejected with ``BUF_ERR.BUSY``.
   * - LOCK or REPLAY during a capture
     - Applies to that sector at its end.
   * - Capture overflow
     - Capture stops, the buffer is Invalid and unlocked, and an accepted LOCK
       or REPLAY for it is cancelled and reported. Live processing goes on.
   * - Thermal asperity during the sync mark
     - The search counts corrupted bits against the tolerance. A miss ends the
       sector with sync-miss status and, with auto-retry, a replay.
   * - ``rst_n`` in mid-sector
     - Every stream, loop and buffer state returns to reset. The decoder
       stream drops valid at once with no last beat.
   * - APB write and a hardware update of the same register in one clock
       (``IRQ_STATUS``, ``BUF_ERR``)
     - A set from the hardware wins over a write-one-to-clear of the same
       bit.
   * - ``COMMIT`` write in the clock a commit is applied
     - The commit is applied and a new request is pending.
   * - Shadow write in the clock a commit is applied
     - The commit copies the shadow as it was before the write. The written
       value reaches the active set with the next commit.
   * - ``BUF_CMD`` in the clock a capture ends
     - The command applies to the sector that was being captured.
   * - ``BUF_CMD`` in the clock a capture starts
     - The command applies to the held sector, as before the capture. A
       LOCK or REPLAY with the starting sector's own tag is rejected with
       ``BUF_ERR.TAG``, because that sector is not yet being captured.
   * - CANCEL in the clock a pending replay would start
     - The replay is withdrawn and does not start.
   * - CANCEL in the clock auto-retry, or the completion of a capture with
       an accepted REPLAY, makes a replay pending
     - The replay is withdrawn, and the sector is locked.
   * - REPLAY or RELEASE in the clock auto-retry makes a replay pending
     - A REPLAY of the held sector's tag is accepted, and the one pending
       replay serves both. A RELEASE changes nothing, because the lock wins.
       From the next clock both are rejected with ``BUF_ERR.BUSY``.
   * - Auto-lock of the held sector in the clock of a RELEASE, or LOCK in the
       clock of an auto-release (the clock in which the state table releases
       the sector)
     - The lock wins.
   * - LOCK or REPLAY for the held sector, or its auto-lock, while a later
       capture runs
     - The held sector is locked and the later capture is discarded. A LOCK
       or REPLAY accepted for the later capture is cancelled with
       ``BUF_ERR.CANCELLED``.
   * - Auto-lock of the held sector in the clock a later capture reaches its
       first word
     - The lock wins and the later capture is discarded.
   * - A later capture ends before the held sector's status is posted
     - The later capture waits in Capturing. When the status is posted, the
       held sector locks if its faults or sync miss match ``FLT_AUTOLOCK``
       (the waiting capture is then discarded), or the waiting capture
       completes and becomes held. Each keeps its own spans.
   * - A live sector starts while a finished capture waits
     - The sector is processed live and not captured.
   * - A ``CTRL`` write whose access phase is in the clock a live sector's
       first beat enters the front end, or the completion of a waiting
       capture in that clock
     - Both act from the next clock, so the sector is captured or not by
       the state before them. It is not captured when a capture was
       waiting.
   * - A live sector starts while the tail of the sector before is written
     - The sector runs live as usual. If it is captured, its capture starts
       in the slot the tail has reached and the shared beats belong to both.
   * - The held sector locks, or a capture is discarded, while a tail is
       written
     - A tail of the held sector runs to its end, also where a discarded
       capture shares it. The tail of a discarded waiting capture stops,
       and its last word is kept or dropped as given under Captures and
       overflow.
   * - A tail write and a pending replay
     - The replay starts only after the tail's last write.
   * - ``rst_n`` during a tail
     - The tail stops with the rest of the buffer state, and no sector is
       held.

The tests that cover these rules are listed in the verification notes,
which also list the rules that no test covers yet.
