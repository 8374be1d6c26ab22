Cranesbill-RDC architecture notes
=================================

The block runs in one 320 MHz clock domain and moves eight samples per clock
from unit to unit as a beat. A beat carries eight lanes (lane 0 earliest) and
a 14-bit sideband (``CRB_SB_*``): valid, start and end of sector, replay,
fault, the 8-bit sector tag and the late-start flag. Within a sector the
beats are contiguous. No unit on the main stream stalls and none has
backpressure, and every unit delays the sideband by its own latency.
Two sectors can therefore be in the pipeline at once, and each unit restarts
its per-sector state on the start-of-sector beat.

Live and replayed sectors share one stream from the front-end input on. The
sequencer in ``crb_frc`` puts either a live beat from the ADC bus or a
replayed beat from ``crb_itp`` on ``frc_sb``, and the units downstream tell
them apart by the replay bit. Apart from APB, the only handshake in the block
is the raw replay stream from the buffer reader into ``crb_itp`` (valid and
ready).

::

   adc_data ─► crb_frc_seq ─► crb_sfe ─► crb_eq ─┬─► crb_vit ─► crb_sync ─► dec_*
                 ▲     │         │               │
                 │     │         ▼               ▼
                 │     │    crb_frc_fault     crb_fdts ─► errors to crb_sfe,
                 │     ▼                                  crb_eq_lms, crb_tr
                 │   crb_frc_buf_capt ─► crb_ram_sp
                 │                          │
              crb_itp ◄─ crb_frc_buf_read ◄─┘
                 ▲
   crb_tr ─► tr_itp_phase, phase_word

Units
-----

Latencies are in clocks. Bound checkers hold the front end, the equalizer,
the tentative detector, the main detector and the sync unit to theirs. The
sequencer latency counts from the register that samples the ADC bus.

.. list-table::
   :header-rows: 1
   :widths: 18 24 44 14

   * - Unit
     - Modules
     - Job
     - Latency
   * - Sequencer
     - ``crb_frc_seq``
     - Samples the ADC bus and read gate, cuts sectors, keeps the 8-clock
       minimum gap and the late start, hands out tags (skipping a locked
       tag), counts sectors in flight for drained, and merges replay beats
       into the stream.
     - 1 to the front-end input
   * - Fault detectors
     - ``crb_frc_fault``, ``crb_frc_fault_span``
     - Saturation, thermal asperity and dropout on the beat at the
       front-end output, loss of lock from ``tr_lol``, freeze masks and
       holdoff, beat erasure flag, sector fault kinds and up to four defect
       spans.
     - flag joins the beat at the equalizer input, freeze one clock after
       the beat
   * - Buffer controller
     - ``crb_frc_buf``, ``crb_frc_buf_capt``, ``crb_frc_buf_tail``,
       ``crb_frc_buf_seed``, ``crb_frc_buf_read``
     - Buffer states, commands and tag checks, auto-lock and auto-retry,
       capture packer (five beats per 256-bit word) and capture tail,
       frequency seed owner, replay reader with a two-word prefetch, slew
       beat and span record, pass start, timing mode and pre-emption.
     - 1 from ``itp_data`` to the front-end input
   * - Replay RAM
     - ``crb_ram_sp``, ``crb_ram_bank``
     - 1,024 x 256 single port from four 256 x 256 banks, a behavioral
       model in simulation and ``fakeram7_256x256`` in synthesis.
     - 1 (read)
   * - Replay interpolator
     - ``crb_itp``
     - 16-beat raw buffer, elastic three-beat window, 8-tap polyphase FIR
       at 1/32 UI on eight lanes, full-scale and span flags, end of pass.
     - 3 from ``tr_itp_phase``, beat 0 four clocks after the filling beat
   * - Front end
     - ``crb_sfe``
     - Input select, offset and baseline subtraction, gain, rounding and
       saturation, full-scale flags, envelope and baseline measures, gain
       and baseline loops.
     - 2
   * - Equalizer
     - ``crb_eq``, ``crb_eq_lms``
     - 10-tap FIR on eight lanes (80 multipliers), sign-error LMS
       coefficient accumulators with the adapt mask.
     - 4
   * - Tentative detector
     - ``crb_fdts``, ``crb_fdts_lane``, ``crb_fdts_chain``,
       ``crb_fdts_ctx_offset``
     - Depth-2 FDTS/DF with 16 planes, an 8-term AND/OR mapper and the
       in-clock lookahead. Also the ideal sample and the error.
     - 6
   * - Timing recovery
     - ``crb_tr``, ``crb_tr_det``, ``crb_tr_cordic``, ``crb_tr_lock``,
       ``crb_tr_slew``, ``crb_tr_drift``
     - Zero-phase start, preamble and Mueller-Muller detectors, CORDIC,
       second-order loop, live and replay phase accumulators, slew-limited
       phase word and replay phase, lock and loss of lock, and the
       frequency estimate of a retimed pass without a seed.
     - 1 (phase register)
   * - Main detector
     - ``crb_vit``, ``crb_vit_engine``, ``crb_vit_acs``, ``crb_vit_bm``,
       ``crb_vit_erase``
     - Eight radix-4 engines over overlapping windows, erasure guard.
     - 68
   * - Sync and output
     - ``crb_sync``, ``crb_sync_search``
     - Sync-mark search, realignment, framing, decoder stream and sector
       status.
     - 3, or 4 when the data does not start on lane 0
   * - Registers
     - ``crb_regs``, ``crb_regs_ctrl``, ``crb_regs_set``,
       ``crb_regs_fdts``, ``crb_regs_lock``
     - APB4 slave, shadow and active settings and tables, commit, status,
       counters, interrupts. Each sector's lock state is queued from its
       last beat until its status is posted.
     - reads take one wait state

``crb_reset_sync`` releases the reset through two flops. The include files
are ``crb_defs.vh`` (widths, sideband, latencies), ``crb_regmap.vh``
(offsets and reset values), ``crb_fdts_defaults.vh`` (generated reset tables)
and ``crb_itp_coef.vh`` (generated interpolator table).

Live sector
-----------

The sequencer registers the ADC bus and the read gate, and the end of a
sector is known one clock after its last beat is sampled, when the gate is
seen low. The beat then enters the front end one clock after it was sampled.
Drained is counted from the first beat sampled at the port to the sector's
status leaving the framing stage, so a commit in the clock in which a first
beat is sampled still comes first.

In its first stage the front end multiplies the eight quarter-code samples
by the gain, and the sum of the offset and the baseline estimate once for the
beat. The second stage subtracts, rounds and saturates. Outside a sector it
outputs zeros, which clears the equalizer's history before every sector because
the minimum gap is longer than the FIR. The equalizer keeps the last nine
samples of the previous beat, multiplies in its first stage and sums the ten
products of each lane in a three-stage adder tree.

The tentative detector follows the construction of "Fixed Decision Delay
Detector for Intersymbol Interference Channel" (Sections IV and V) and the
signal-space partitioning paper on FDTS (Sections III and VI). Each equalized
sample is multiplied once by f0, f1 and f2, the common terms are formed by
adds, and every plane is a trit vector over them, so a plane costs adds
only. Per lane and plane the exact difference of the dot product and the
base threshold is formed once and narrowed. The eight context offsets of a
plane are computed from the table through one register stage and shared by
all lanes. Contexts that differ in every prior decision give sums of
opposite sign, so each plane forms four sums and negates them, and each of
the eight is saturated on its own.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - 1
     - the 24 multiplies by f0, f1 and f2
   * - 2
     - u0, u1 and u2 from the products of the beat
   * - 3
     - lanes 6 and 7 add the first products of the next beat, then the exact
       plane differences (21 bits)
   * - 4
     - saturation to 19 bits, the compares against the context offsets and
       the mapper, giving 64 conditional decisions
   * - 5
     - the chain of eight 8-to-1 selections, seeded by the last three
       decisions of the previous beat
   * - 6
     - ideal sample from a 16-entry table of the target, error and the output
       registers

Lanes 6 and 7 need the first two samples of the next beat, which costs one
clock. The plane difference is registered inside ``crb_fdts_lane`` because
the path from the common terms to a conditional decision was too long for
one clock in a trial mapping.

In the Viterbi detector window *w* decides symbols 64w to 64w+63 with a
32-symbol warm-up and a 32-symbol tail. An engine takes two symbols per
clock, so a window takes 64 clocks and a new one starts every 8 clocks.
Eight engines in strict rotation keep pace, and the rotation pointer carries
across sectors, so at the minimum gap the engine that a new sector's first
window needs has finished with four clocks to spare. Within a sector there is
no slack, and a bound assertion checks that a window never goes to a busy
engine. Each engine has its own sample buffer, two branch-metric blocks of
16 squared distances (the distance saturates before the square, which is
exact because every distance above 181 clips at every shift) and a 64-bit
register-exchange survivor per state. A path that has used a removed branch
keeps a flag so that it loses every compare against a clean one.

The sync search compares the last ``SYNC_LEN`` decided bits at all eight bit
positions of a beat in parallel with the popcount pipelined, and the first
match in the window wins. A shifter realigns the data so that the first bit
is lane 0 of the first decoder beat. When that bit is not on lane 0 the first
decoder beat waits for the next Viterbi beat, which is the one extra clock in
the table. The status of a sector is posted 3 clocks after its end beat
leaves the Viterbi detector, or 4 when a short sector's last bits go out in
the clock after its end.

Loops
-----

Every loop is restarted by the first beat of a sector and takes errors only
from the sector now entering, so the tail of the sector before never steers
it. The latencies below are counted from the pipeline registers. The
latency of a loop runs from a beat at the front-end output
(at the equalizer input for LMS) to the first beat that its correction
reaches at the same point. The first estimates are the figures the budgets
were made with.

.. list-table::
   :header-rows: 1
   :widths: 20 22 20 10 28

   * - Loop
     - Detector input
     - Latency as built
     - First estimate
     - Freeze and restart
   * - Timing, acquisition
     - front-end output, preamble DFT and CORDIC angle
     - 6 to the accumulator, 1 word register, 4 external, 3 to the
       front-end output = 14
     - 10
     - coasts (no proportional term, frequency held), restarts from
       ``TR_FREQ``
   * - Timing, tracking
     - equalized and ideal samples (Mueller-Muller)
     - 15 to the accumulator + 8 = 23
     - 20
     - as acquisition
   * - Retimed, acquisition
     - as live
     - 6 to the replay accumulator, 1 phase register, 3 in ``crb_itp``, 3
       to the front-end output = 13
     -
     - coasts, restarts from the captured seed (0 without one, then the
       preamble estimate)
   * - Retimed, tracking
     - as live
     - 15 + 7 = 22
     - about 19
     - as retimed acquisition
   * - Gain
     - error times ideal sample
     - 15
     - about 16
     - holds, restarts from ``FE_GAIN``
   * - Baseline wander
     - error, or the fast estimate in thermal-asperity mode
     - 15, and the fast estimate uses the two beats before
     - about 16, 3
     - holds (normal mode only), restarts from 0
   * - LMS
     - error sign and the delayed FIR inputs
     - 12
     - about 16
     - holds, restarts from the table or keeps the adapted values
       (``EQ_LMS`` [5]), restarts from a newly committed table

The 6 clocks from the front-end output to the timing accumulator are the
preamble DFT (1), the three-stage CORDIC, the proportional and integral
register and the accumulator. Each CORDIC stage holds three rotations. The
tracking path adds the equalizer and the tentative detector (10 clocks) and
three stages of Mueller-Muller products and sums ahead of the same two
registers. The phase accumulator has 7 integer and 16 fraction bits, and the
integrator is clamped at 500 ppm live and 1,250 ppm retimed. With the loop
enabled the live phase carries over from one sector to the next, and only the
frequency restarts.

Zero-phase start measures beats 2 and 3 of a live sector. The second beat's
DFT is added to the first on its way into the CORDIC, and the move enters
the accumulator in the clock its angle leaves the CORDIC, 8 clocks after the
first beat is at the front-end output. The word slews to it at 16 steps per
clock in one to four clocks. The detector then stays blanked for 7 clocks
until samples taken after the last step reach it, and tracking waits a
further 14 so that its equalized beats hold only such samples. With four
slew clocks the first acquisition correction reaches the samples at beat 33
(symbol 264), and at beat 30 (symbol 240) with one. The first lock budget
had corrections back by symbol 216, which the DFT, CORDIC and word
registers and the external delay do not allow, so the lock target rests
mostly on the zero-phase-start accuracy and the drift until the first
correction. The README gives the results that ``make test-top-lock_target``
and ``make test-lock-many`` measured.

The fault detectors judge the beat at the front-end output, and the freeze
and the thermal-asperity mode that beat *n* causes act from the next clock,
in which beat *n* + 3 enters the front end. The erasure flag of a
beat joins its sideband at the equalizer input and travels with it to the
Viterbi erasure guard. Loss of lock is the level ``tr_lol`` from timing
recovery. It judges a beat some clocks after the beat left the front end, so
the sector's lock record stays open until the next sector starts there or 16
clocks after its last beat, whichever comes first. A rise of ``tr_lol`` in
that time also leaves ``crb_frc`` as the pulse ``frc_lol_erase``, delayed by
the equalizer latency so that it enters ``crb_vit`` with the beat that was
at the front-end output in its clock. ``crb_vit_erase`` then marks every
beat of the declared sector in its 66-stage line, which it finds from the
stage of the last first beat that entered. Sector fault kinds wait in
a 16-entry queue for ``sync_done``.

Replay path
-----------

A capture writes the live beats on ``frc_sb`` as they enter the front end,
and then the ADC beats of the next ``CAPT_TAIL`` clocks as its tail
(``crb_frc_buf_tail``), up to the end of the buffer. The packer fills a
256-bit word with five beats (240 bits) and writes one word every five
clocks, starting at the word after the previous capture's tail and wrapping,
so the held sector survives until the new capture completes or a write
reaches its first word. The packer sees one stream of beats, so a sector
that starts inside the tail of the one before joins that stream in the slot
it has reached, and the shared beats are written once. The capture also
keeps:

- the slew beat, the first captured beat sampled with the word of the slew
  end, which enters the front end 5 clocks after ``tr_slew_done``,
- the live phase of each word, a 16-bit unwrapped count of the phase word
  that sampled its slot-2 beat (the slew beat's own phase in the word that
  holds it), written in the 16 bits above the five beats, and the live
  phase of the slew beat,
- the live loop's frequency as a seed, offered once by timing recovery
  when its loss-of-lock threshold rule first arms (or after beat 192 when
  the loop is pinned at its limit),
- the defect spans, which ``crb_frc_fault_span`` hands over in the clock
  after the sector's last beat, with their count and overflow,
- whether the sector lost lock or never locked.

A pending pass starts on a drained clock with the read gate low, no commit
pending and the gap met, and its timing mode is fixed then from
``ALT_TR_MODE`` and the held sector's lock record. The reader keeps two words
(the one being offered and the one behind it) and offers at most one raw
beat per clock. With a read latency of one clock and one read per five
beats, two words keep one beat per clock going. Capture and replay never
share the RAM port, because a capture needs an unlocked buffer, a pass a
locked one, and a pass waits for the last tail write. A held pass reads the
sector's beats only, and a retimed pass reads the tail as well.

``crb_itp`` holds up to 16 raw beats and emits beat 0 once 2 of them (held
pass) or 16 (retimed pass) are in. One phase serves the eight lanes of a
beat, and a wrap of the phase since the previous beat moves the window by one
sample either way, so a beat consumes seven, eight or nine raw samples. The
filter runs in three stages: tap and coefficient row selection, 64 products
of 6 by 10 bits, then the sum, rounding and saturation to 8-bit quarter
codes. Row 0 is a unit impulse, so a held pass
gives four times the captured codes and its front-end output is bit-exact
with the live pass. Spans are compared with the unit's own read position in
captured beats, so a lead and a span stay on the defect whatever the slips.

Because the reader supplies one beat per clock and a retimed pass consumes up
to nine samples per clock, forward slips are served from the prefilled raw
buffer. Its headroom covers a net forward slip of 90 samples, about 2,200 ppm
over the longest sector. A retimed pass ends with the sector's last beat, so
it has as many beats as the live pass. A capture that slipped forward against
the disk leaves the last written symbols outside its gate, and the pass reads
them from the tail, which covers the slip bound with 11 of its 12 reset
beats. Only a tail cut short by the end of the buffer, or a smaller
``CAPT_TAIL``, ends the pass early, when the next beat would reach past the
raw beats read.

In a retimed pass ``crb_itp`` first takes the live loop's moves back out.
Each raw beat carries the live phase of its word, and from the slew beat on
the interpolator subtracts the live phase's change since the slew beat from
the loop's phase, following it at up to 16 steps per beat. The samples then
carry the disk's own timing after the live zero-phase start, whatever the
live loop did later, including a slip inside a defect. Timing recovery runs
the same detectors and filter on the replayed beats with the alternate
gains, but adds to a separate replay accumulator that starts at 0 with the
frequency at the captured seed, and the live phase word holds. Zero-phase
start measures beats *b* + 1 and *b* + 2, where *b* is the recorded slew
beat, because the captured samples already carry the live move. A pass
without a seed starts from frequency 0 and, in ``crb_tr_drift``, measures
every pair of adjacent beats from *b* + 1 on. A pair is free when the
pass's own fault detectors freeze timing on neither beat. A beat that only
a recorded span freezes carries the same codes that the detectors judge
again, so it counts as free unless its envelope is below the dropout
threshold. ``crb_frc`` sends this freeze as ``frc_estimate_freeze`` beside
``frc_freeze``. The first free pair makes
the zero-phase-start move whatever ``ZPS_EN`` says, and the frequency comes
from the first free pair whose partner 16 pairs before is free too,
kept in a 16-entry history. The pass takes 8 beats only when no 16-beat
estimate can move the phase before ``TR_SWITCH``, and then adds the
drifts of two pairs to halve the noise. A pass that reaches its set
point, pair *B* - 12 (or *B* - 9 when its first pair comes later), with no
free pair takes every pair it has measured as free from then on, so a
preamble that its own detectors freeze throughout still gives a move and
an estimate. Otherwise a frozen pair never moves the phase.
``tr_itp_phase`` follows the replay accumulator at up to 31 steps per
clock, so the interpolator can tell the wrap direction, and a move takes one
to three clocks. A held pass keeps the loop open and feeds its errors to the
lock detector alone.

A read gate during a pass pre-empts it. The reader stops, ``frc_pass_abort``
empties the interpolator, and the stream into the front end ends with the
beat of that clock. A pass cut before its first beat still sends one beat
with start and end, so every pass posts exactly one status.

Pipelines and budgets
---------------------

Every multiply has its own stage. Because the front end multiplies its bias
separately and subtracts it afterwards, the lane multiplies stay 8 by 10
bits. The Viterbi squares are formed as one row of partial
products per magnitude bit.

The logic that must close in one clock is:

- the FDTS chain of eight 8-to-1 selections,
- the radix-4 add-compare-select (one 12-bit add, six parallel 12-bit modulo
  compares and a one-hot select per state),
- the loop accumulators (23-bit phase, 20-bit frequency with its clamp,
  26-bit gain and baseline, 28-bit LMS taps) and the lock average,
- the window advance of ``crb_itp`` and the control state of the sequencer
  and the buffer controller.

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Budget
     - Target or first estimate
     - Status
   * - Clock
     - 3,125 ps at the ASAP7 slow corner with 50 ps of setup uncertainty for
       phase slewing
     - timed before placement by ``make synth``, with the slack in the
       README
   * - Area
     - about 225,000 cells with the replay interpolator (210,000 before
       it) plus four RAM macros, an estimate and not a requirement
     - well over the estimate in the ``make synth`` results of the README
   * - RAM
     - one port, with one 256-bit access every five clocks for capture and
       one every 4.4 clocks for a retimed pass
     - at most one access every five clocks in both, the retimed excess
       coming from the prefilled raw buffer

The ``make synth`` figures in the README cover the whole design, the live
phase record, the de-rotation, the frequency seed and the per-sector lock
queue included.
