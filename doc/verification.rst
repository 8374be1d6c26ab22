Verification notes
==================

The block has one transaction-level reference model in ``dv/model``, written
from the interface specification. Expected values come from that model, from
the brute-force FDTS, from the floating-point Viterbi or from the written
data. Two kinds of check compare the block with a second run of itself,
because the rule they check is a relation between two runs: ``XHELD``
(a held pass gives the same front-end beats as its live pass) and
``zps_half_turn_down`` (``RB_PHASE`` against a reference run). Each test that
uses one says so below. Only the tentative detector, the Viterbi detector
and the replay interpolator have testbenches of their own. Everything else
is checked at the ports of ``crb_rdc``.

The RTL simulations run in Verilator with assertions on, random initial state
(``+verilator+rand+reset+2``), fixed seeds and a cycle watchdog. The
gate-level runs use Icarus Verilog (see Gate-level simulation). The bound
checkers in ``dv/sva`` watch every unit boundary (contiguous valid from start
to end of sector, start and end pairing, sideband delay equal to the unit's
latency), the APB4 protocol on both sides, the decoder stream and the
phase-word step.

The checker of the fault detectors keeps its own account of the freeze
masks and the holdoff and compares the loop freeze with it in every clock.
It also checks that the thermal-asperity mode comes only with an asperity
fault, that every flagged beat has an erasing fault or a replay span, that
at most four defect spans are recorded, each with its first beat not after
its last and after the span before, that every sector's fault status is
posted exactly once, and that timing recovery restarts its lock state on
the first beat of every sector, which the loss-of-lock fault relies on. The
detectors read their settings from a copy taken one clock after the active
set, and the checker requires that copy to equal the active set at every
beat the detectors judge.

A declaration of loss of lock reaches the main detector as a pulse. The
fault checker rebuilds each sector's lock window and asserts that the pulse
follows every rise of ``tr_lol`` in the window with the erase bit set, by
the equalizer latency, and nothing else (``a_lol_erase_at_detector``). The
Viterbi checker numbers the sectors at its input and asserts that every
beat of the declared sector that entered 1 to 65 clocks before the pulse
leaves erased (``a_lol_erase_back``).

Model
-----

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Part
     - Contents
   * - ``crb_model.py``
     - bit-true front end, equalizer, windowed Viterbi, erasure guard, sync
       search and framing, and the sector sequencer at the ports
   * - ``channel.py``
     - random data, sector layout (2T preamble, sync mark, data, pad), target
       response at the nominal ADC scale, Gaussian noise, 6-bit rounding and
       clipping, the Lorentzian channel of the head model and the
       least-squares FIR table that equalizes it to a target
   * - ``float_viterbi.py``
     - unquantized Viterbi with full-length traceback, the BER reference
   * - ``fdts_tables.py``, ``fdts_lp.py``
     - Delaunay neighbor pairs by linear programming, in-class faces dropped,
       the AND/OR map, the minimum-distance fallback, register images and the
       generated reset tables
   * - ``fdts_brute.py``
     - brute-force minimum-distance FDTS with the code constraint, reporting
       samples whose nearest point is not unique
   * - ``itp_model.py``
     - bit-true replay interpolator: the de-rotation by the recorded live
       phase, slips from the beat phases, the 8-tap interpolation from the
       coefficient include, full-scale flags, span flags, pass length,
       output clocks and aborts
   * - ``fault_model.py``
     - saturation, asperity and dropout detectors of one sector from the
       front-end measures, beat flags from the erase masks, fault kinds and
       defect spans with their first beat moved back
   * - ``itp_vectors.py``
     - vectors of ``crb_itp`` for its unit testbench from that model: every
       table row and phase value, slips both ways (+-1,000 ppm, +2,100 ppm
       over 5,120 beats, -8,000 ppm, +12,000 ppm), held passes with random
       phase inputs, spans with lead, aborts and the end-of-pass rule.
       De-rotation cases: live steps, ramps and jumps past the slew limit
       of both signs, a 200 ppm drift, a whole UI spread over tens of
       beats, the slew beat at 0 and in every word slot, the 16-bit counter
       wrapping, values before the slew beat, held passes with random
       records, loop slips both ways on top, spans, aborts and short
       passes. The writer fails if a row, a slip direction or a de-rotation
       case class (judged on the model's plan of each pass) is missing.

The model's own tests (``make test-model``, ``make test-fdts-model``)
reproduce the nine Delaunay pairs of Table 1 of "Fixed Decision Delay Detector
for Intersymbol Interference Channel" with the paths numbered as in its
Fig. 2, top to bottom with +1 on the upper branch (1 = +++ to 8 = ---), and
the truncated squared distances of the {1, 2, 1} channel quoted in Section V
of the signal-space partitioning paper on FDTS.

Tests
-----

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Make target
     - What it checks
   * - ``test-fdts``
     - ``crb_fdts`` against the brute-force FDTS on every unique sample and
       against the table classifier on ties: random data, inputs on planes,
       code-violating paths, 8-bit extremes, decisions every clock, sector
       starts with no prior decisions, reset in mid-sector
   * - ``test-vit``
     - ``crb_vit`` bit-exact against the model: random sector lengths,
       sectors at the minimum gap, erasure guard, the run-length mask,
       extremes, noisy data, reset in mid-sector, and loss-of-lock
       declarations in mid-sector, in the gap after a sector, in the clock
       the next sector starts, past the reach of the line and at random
   * - ``test-vit-ber``
     - Viterbi BER target against the floating-point Viterbi
   * - ``test-top``
     - the whole block at its ports, tests listed below
   * - ``formal-fdts``
     - proof of the FDTS lane against nearest-neighbor search
   * - ``formal-replay``
     - bounded proof that the replay controller neither loses nor duplicates
       a sector, and a cover task that reaches its main cases
   * - ``test-itp``
     - ``crb_itp`` bit-exact against the interpolator model, on the model's
       own vectors and on a second set built in the unit's folder: held
       passes, every table row, slips both ways at offsets up to 26,000 ppm
       and forward slips near the raw buffer's headroom, full-scale codes,
       spans with lead, the end-of-pass rule, captures with a tail (retimed
       passes of exactly the sector's beats at slips of about 70 samples
       both ways, and short passes where the tail is too short), aborts, a
       reset in mid-pass and a start that abandons a pass, with the sos
       clock checked against the fill rule and the bound checker on
   * - ``test-itp-model``
     - the interpolator model against the coefficient table (DC gain, unit
       impulse at phase 0), held passes equal to four times the codes, the
       slip rule, a slow sine at every row against its exact value, the
       word record, the de-rotation targets and slew limit modulo 2^16, and
       a float check of the de-rotation: a slow wave sampled at instants
       moved by a known live record (steps, a ramp through more than a UI,
       a 200 ppm drift) comes back on the uniform grid of the slew beat
       within the table's own error at a constant loop phase

A top-level test that fails prints one line per failed check kind
(``CHECK <test> <kind> FAIL``) and then ``CHECK <test> END <n>`` before its
verdict. The kinds are the register reads (``apb``), the decoder stream
(``stream``, and ``bytes`` for beats that never came), wrong bits delivered
unerased (``unerased``), erasures outside the allowed lanes (``erased``),
fewer wrong bits than a test demands (``too_few_wrong``), the tentative
decisions (``decisions``), the live lock rule (``lock``), the loop measures
(``loop``), the two halves of the lock rule of a replay pass
(``replay_decisions`` and ``replay_phase``), the outputs after reset
(``reset``) and every other testbench check (``checks``). A known failure
is listed in ``TOP_KNOWN_FAIL`` (``dv/tb/top.mk``) as ``test:kind``, one
entry for each kind it fails, with the reason in a comment.
A bound checker assertion that fires is a kind of its own,
``sva.`` followed by the assertion's name, and a test listed for one runs
with a raised error limit so that its own checks still reach their END
line. ``dv/tb/top_verdict.sh`` reports a listed test as a known failure
only when its failed kinds are exactly its listed kinds. Any other failure
of a listed test fails the run: another kind, a checker that is not listed,
any other simulator error, the watchdog, a crash, or ``CHECK`` lines that
are missing or do not parse. A listed kind
that passes fails the run too, so the list cannot go stale.

The top-level tests are ``random_sectors``, ``back_to_back``,
``late_start``, ``sync_tolerance``, ``sync_miss``, ``short_sector``,
``full_scale``, ``table_write_gate_high``, ``commit_with_gate_rise``,
``reset_mid_sector``, ``apb_first_cycle``, ``pslverr``, ``fdts_clean``,
``tags``, ``fir_taps``, ``fe_gain_offset``, ``saturation_fault``,
``fault_settings_commit_edge``, ``fault_settings_replay_commit``,
``fault_settings_after_reset`` and ``reset_gate_edge``.
``fir_taps`` and ``fe_gain_offset`` run some sectors
at an SNR where the model predicts wrong decisions, because noiseless
decisions hide an arithmetic error of a few LSBs in the front end or the
equalizer. Each compares every decoder beat with the model and reads the
sector status, counters and interrupt status over APB. ``saturation_fault``
checks that long runs of full-scale codes set the saturation kind of the
sector status. ``stale_tag`` checks that buffer commands with a tag that is
neither held nor capturing are rejected.
``fault_settings_commit_edge`` changes one fault setting at a time
(``FLT_SAT``, ``FLT_TA``, ``FLT_DROP``, ``FLT_SPAN_MERGE``, ``FLT_LOL``,
``FLT_HOLDOFF`` and the erase bit of ``FLT_MASK``, with multi-beat
saturation windows and dropout times and the 0 values that act as 1) by a
COMMIT that is pending while a sector drains. A probe sector whose first
beat is sampled in the clock of the copy must have its first beats judged
with the new value. A probe whose first beat comes one clock earlier holds
the copy off and must be judged with the old value, and the same probe
played after the copy with the new one. ``fault_settings_replay_commit``
does the same for a replay pass with ``ALT_FLT_TA``, ``ALT_SPAN`` and
``FLT_DROP``, with the COMMIT written one clock before and in the clock the
pending pass starts. ``fault_settings_after_reset`` resets the block with
``FLT_SAT`` committed to another value and checks that the first sector
after the release is judged with the reset value. The holdoff case is judged on
``RB_GAIN`` by the freeze rule, because the model has no gain loop. The three
tests read ``CNT_FAULT`` and the ``FAULT`` interrupt after every sector and
pass, and expect them to count a status with ``SECT_STATUS.FAULT`` set. The
erase mask case (a saturation without its erase bit) must therefore leave both
unchanged, and a pass flagged only by its recorded spans (``ALT_SPAN``) must
count.

``reset_gate_edge`` resets the block while it is idle, while a live sector
is delivering with its gate high, and while a held replay pass is
delivering. After each release the gate is first sampled high in clock 1, 2
or 3, or it is held high through the reset and the release. A gate high in
clock 1 carries a whole sector with its mark, which must not be delivered,
and is then lowered for 1 clock (8 clocks when it was held high) and raised
again for the sector that must start. The decoder beats, ``SECT_STATUS``,
the counters, ``NEXT_TAG``, the interrupt status and the held capture's tag
are checked against the model, and an APB read of ``CNT_SECTORS`` falls in
the first clock after every release.

The tests below take the register map and the sequencing corners that the
tests above leave out. Their expected register values come from the model's
reset table and the register map, and their decoder beats and statuses from
the model, as above.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``regmap_settings``
     - ``TR_GAIN_ACQ``, ``TR_GAIN_TRK``, ``TR_SWITCH``, ``VIT_MASK``,
       ``VIT_CTRL``, ``SYNC_WIN_START``, ``ERASE_GUARD``, ``ALT_FE_AGC``,
       ``ALT_FE_BLW``, ``ALT_EQ_LMS``, ``ALT_EQ_ADAPT_MASK``,
       ``ALT_ERASE_GUARD`` and ``FLT_SPAN_MERGE``: reset value, writable bits,
       each byte strobe alone and in pairs, a zero strobe, and read-back of the
       shadow copy before and after COMMIT. A ``SYNC_WIN_START`` past the mark,
       written with a COMMIT while a sector is in flight, reads back at once,
       leaves that sector found and makes the next one miss. Two noisy sectors
       with a changed ``VIT_CTRL`` and ``VIT_MASK`` match the model beat by
       beat.
   * - ``one_byte_sector``
     - ``SECTOR_BYTES`` = 1: each sector is one decoder beat with first and
       last set, alone and two at a short gap, then a read gate of a single
       beat, which misses its mark
   * - ``commit_on_drain``
     - a second COMMIT written 3, 2, 1 and 0 clocks before the first drained
       clock, so that one write falls into the clock of the copy:
       ``COMMIT_PENDING`` ends clear, the new ``SECTOR_BYTES`` reads back and
       the next sector has the committed length
   * - ``commit_during_replay``
     - a COMMIT written while a held replay pass delivers: ``STATUS`` shows
       ``COMMIT_PENDING`` and ``REPLAYING`` together, 100 clocks apart, the
       pass keeps its old length, and the next pass and live sector use the
       committed ``SECTOR_BYTES`` and ``ALT_FE_GAIN``
   * - ``replay_abort_early``
     - a live gate while a replay pass of an 800-symbol preamble has not yet
       delivered a beat: the pass posts a status with ``ABORT`` and
       ``REPLAY`` set and ``SYNC_MISS`` clear, with no decoder beat, the
       request stays pending, and the rerun delivers the whole sector
   * - ``zps_half_turn_down``
     - ``LOOP_EN`` = 0 in two runs. Each first plays a sector with
       ``ZPS_EN`` clear and ``TR_FREQ`` at 0, which must leave ``RB_PHASE``
       at exactly its ``TR_PHASE`` with zero fraction (0x30, and 57 steps
       lower for the reference run). A sector with ``ZPS_EN`` set and
       ``TR_FREQ`` at -2 steps per clock follows. Its target gives a move
       of -57 steps, so that the word slews down by four full steps in a
       row, and none in the reference run. ``TR_PHASE`` is set to the same
       other value in both runs, so a start that loaded it would end the
       runs 57 steps apart. ``RB_PHASE`` after the second sector must have
       zero fraction and be the same in both runs. The frequency starts
       and stops with commits taken in drained clocks, so it runs for the
       same clocks in both. The starts follow from the specification, and
       the end is compared with the block's own reference run, because the
       test does not count those clocks from the APB, drain and commit
       timing of the specification.
   * - ``late_seed``
     - the loop open to errors (integral shift 31, every acquisition error
       positive) with ``TR_FREQ`` at the limit 33,554 on a 193-beat
       preamble sector, so that the seed is offered after beat 192, once the
       capture has ended: a retimed pass leaves ``RB_FREQ`` within 1,024 of
       the seed, and the same case from ``TR_FREQ`` = 0, with no seed,
       leaves it within 1,024 below 0

The loop tests play sectors through a closed-loop head model
(``crb_head_model.sv``) instead of fixed codes. It sums the Lorentzian
transition responses of the written bits (PW50 2.0 UI, 18 codes at an
isolated transition peak) at the true sampling instant of every sample, which
is the starting phase, plus the frequency offset in ppm, plus the phase word
applied 4 clocks after it leaves the port, slewed by at most 16 steps per
clock and kept unwrapped. A larger word samples later. The model then applies
the preamp gain error, a first-order high-pass corner, a DC offset, Gaussian
noise, thermal asperities, dropouts and phase disturbances, and rounds and
clips to the 6-bit codes. It records the true sampling phase of every sample.
The FIR table is the least-squares fit of the channel to the EPR4 target
{24, 24, -24, -24} at the nominal phase, and the FDTS tables come from the
model for that target. The nominal SNR is 24 dB, the energy of the sampled
symbol response over the noise variance at the ADC. The expected decoder
output is the written data.

We apply the lock rule at the end of a sector. The settled phase is the mean
sampling phase error from symbol 256 to the end, the phase must stay within
0.1 UI of it over that span, and the tentative decisions must equal the
written preamble from symbol 256 on. A loop that settles a whole symbol away
delivers the same bits a symbol later, so the decisions are compared at that
offset. The offset is counted from the phase at which the FIR table was
fitted, which the stimulus gives for a sector on another operating point.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``head_open_loop``
     - model self-check with the timing loop off: ``TR_PHASE`` and
       ``TR_FREQ`` cancel the channel's phase and frequency offsets, and
       every sector meets the lock rule and delivers its data
   * - ``head_model_codes``
     - the head model's codes equal those of a Python copy of it
       (``head_channel.py``) beat by beat, with the word held, for a
       Lorentzian sector with phase and frequency offsets, gain error,
       high-pass corner, DC offset, noise, a thermal asperity, a dropout, an
       overdrive, a phase disturbance and samples clipped at the rail of
       their own sign, and for a sector through the {1.0, 0.4, -0.1}
       symbol response
   * - ``lock_target``
     - lock target: 20 sectors from +0.5 and -0.5 UI at +200 and -200 ppm,
       five seeds each, 512 preamble symbols and 512 data bytes, so that an
       untracked 200 ppm drifts by more than 0.8 UI after symbol 256. One
       line per sector and a summary give the worst excursion and the first
       correct symbol.
   * - ``loop_lms``
     - the LMS measure of the specification (Equalizer): a table within 16
       LSB of the least-squares coefficients, ``EQ_LMS`` = 0x18, a sector of
       33,336 symbols. The coefficients read back after the sector give at
       most 1.2 times the mean squared error of the rounded least-squares
       coefficients over the last 8,192 symbols
   * - ``loop_lms_detuned``
     - sign-LMS from a far detuned table with the timing loop closed: the
       mean squared detector error over the last 2,048 samples is at most
       twice what the model gives for the least-squares table, where the
       start gives at least three times that
   * - ``loop_gain``
     - the gain measure of the specification (Front-end loops): from
       ``FE_GAIN`` 512 and 128, ``FE_AGC`` = 0x108, ``RB_GAIN`` after the
       sector is within 4 % of the least-squares gain over the last 8,192
       symbols
   * - ``loop_gain_channel``
     - channel gain errors of +6 and -6 dB with the timing loop closed:
       ``RB_GAIN`` ends within 6 % of the inverse gain, each sector locks and
       delivers its data
   * - ``loop_baseline``
     - the baseline measure of the specification (Front-end loops):
       {1.0, 0.4, -0.1} behind a high-pass corner at 1/2,000 of the symbol
       rate, ``FE_BLW`` = 0x106. The RMS of the 2,048-symbol means of the
       detector error from symbol 4,096 is at most 0.4. The model first
       shows that the same sector misses it without the loop.
   * - ``loop_baseline_offset``
     - DC offsets of 3, -4 and 2 codes behind high-pass corners of 0.002 to
       0.01 of the symbol rate with the timing loop closed: ``RB_BASELINE``
       ends within 3 quarter codes of four times the offset, each sector
       locks and delivers its data
   * - ``loop_freeze``
     - a saturation fault from a 3x overdrive with every loop in its freeze
       mask: ``RB_GAIN``, ``RB_FREQ``, ``RB_BASELINE`` and ``RB_COEF0`` to
       ``RB_COEF9`` read the same twice, 120 beats apart, inside the
       overdrive, and the sector reports the fault. The same sector with the
       freeze bits cleared first shows that ``RB_GAIN`` does move there.
   * - ``loop_back_to_back``
     - four sectors at the minimum gap, each from its own phase, frequency
       and gain offset, each meeting the lock rule and delivering its data
   * - ``loop_full_sector``
     - two 4,096-byte sectors with every loop closed at the nominal SNR,
       with phase, frequency, gain, offset and high-pass errors together:
       lock rule, every bit against the written data and
       ``SECT_STATUS.LOCKED`` set
   * - ``lock_status_gap``
     - a 32-beat preamble burst, too short to lock, and a 256-byte sector at
       the minimum gap, in both orders, then the long sector followed by a
       one-beat sector, with the lock threshold at 0xFFFF so that the long
       sector locks with its 16th detector error: ``SECT_STATUS.LOCKED`` is
       clear for the short sectors and set for the long one. Where the
       second sector is the burst or the long one, the first sector's status
       is read while the second is still in flight.

The three measures of the specification run with the timing loop off and the
word held at 0. They set ``FLT_SAT`` to 0x01FF rather than the
specification's 0, a count of 255 full-scale codes in a one-beat window,
which no beat of eight samples reaches, so no saturation fault is raised
either way. There the Python copy of the head model gives the exact
codes, so the least-squares references are computed on the samples the
block sees. The thresholds of ``loop_lms_detuned``, ``loop_gain_channel`` and
``loop_baseline_offset`` are ours.

The phase-word step checker (``crb_phase_sva``) is instantiated on the port
in the testbench and runs with assertions on in every top-level test.

Replay proof
------------

``make formal-replay`` runs the sector sequencer, the buffer controller, the
capture packer and the replay reader in SymbiYosys with a two-word buffer (ten
beats), 3-bit beats, a 2-bit live phase for each beat and a 2-bit frequency.
The environment is free: the live phases, the frequency and its takes, read
gate, commands with
tags near the counter, capture and retry controls, fault and sync-miss
results, interpolator readiness, and the time at which each sector's status
is posted (up to three sectors in flight, in order). The interpolator model
starts its output after its first raw beat, keeps it contiguous and ends it
at a time of its choosing after the last raw beat. A replay pass's last data
beat leaves the framing stage at a time of the environment's choosing unless
the pass was pre-empted first. ``CAPT_TAIL`` is held at 0 in the proof, so
every capture starts in slot 0 and a pass reads exactly the sector's beats.
The capture tail, captures that start inside a tail and retimed passes that
read it are checked only in simulation, by the checker bound to ``crb_frc``
(below) and the tail tests.

The properties are checked as immediate assertions to depth 30 (smtbmc with
bitwuzla), and the same properties run as concurrent assertions in the
checker bound to ``crb_frc`` in every top-level test:

- a pass starts only for an accepted REPLAY or auto-retry, and a request
  stays visible (pending, running or with its pass in flight) until it
  completes or is cancelled with ``BUF_ERR.CANCELLED`` or CANCEL;
- ``REPLAY_DONE`` comes once per request, only after a pass that took every
  sector beat, or one whose last data beat had left the framing stage;
- in every pass each raw beat has the next index from 0, lies in the
  capture, carries the captured data (an arbitrary tracked beat in the
  proof, every beat in simulation) and is last exactly at the captured
  length, and replay beats carry the captured tag;
- a pre-empted pass is closed with an end beat and marked, is not pending
  until its status is posted, is pending again in the clock after an
  aborted status, and its rerun starts again from beat 0;
- no RAM write reaches a locked sector other than its own tail, capture and
  replay never share the RAM port, and a capture starts only with capture
  enabled on an unlocked buffer;
- in simulation, the packer writes exactly the capture's beats and those of
  the tails its own record predicts (``CAPT_TAIL`` beats, fewer at the end of
  the buffer, none after a discard while waiting), a capture that starts
  inside a tail starts in the slot the tail reached, a retimed pass reads
  the sector and its tail and a held pass the sector only, and
  ``frc_sect_beats`` is the held sector's length;
- a pass takes the timing mode that ``ALT_TR_MODE`` and the held sector's
  lock status select when it starts, and a capture records as its slew beat
  the first captured beat that enters 5 clocks after a slew end, with that
  beat's live phase;
- every raw beat carries the live phase its word keeps (slot 2, the last
  beat of a short word, or the slew beat in slot 3 or 4, with words counted
  from the capture's start slot), the same for the beats of one word. The
  simulation checker skips a word whose slot 2 lies ahead of the sector or
  past the beats of a stream that a later capture continued. The proof checks
  the word of the tracked beat with live phases chosen by the environment. In
  simulation the checker unwraps ``phase_word`` itself and checks every beat
  and the slew beat's phase, which must not change during a pass;
- a pass gets as its frequency seed the last take that belongs to its
  sector by the age rule of the specification, valid only when there was
  one, and the seed does not change during a pass. The proof's environment
  gives no take while the block is drained or within 8 clocks of a replay
  beat, as timing recovery takes only inside a live sector.

The cover task (depth 30) reaches a complete pass, a pre-emption, a
pre-empted request completed by its rerun, a pre-empted pass that was
already complete, an overflow with a cancelled command, a discarded
capture with a cancelled command, a capture that kept a frequency seed and
a raw beat of a word that keeps its slew beat's live phase, a take of a
capture that waited for the held sector's status, and a pass whose status
comes exactly at its bound.

Task ``prove`` checks the request and data properties above to depth 30 with
the environment free. Tasks ``lemmas`` and ``bound`` prove by induction (abc
pdr) that a pass that starts posts its status by *c* + 3 + *N* + *X* + *Q*,
the bound of the Pass duration section of the specification, at the 10-beat
buffer. Seven progress lemmas carry the induction: a waiting pass is being
read, is ending at the front end or waits for its status and nothing else
waits. Its bound is fixed by the held capture while it is read. The reader
offers a beat in every clock from the third. Its age before and after the
last raw beat is bounded by the beats taken, the stalls and the tail. *Q*
clocks remain when its end enters the front end, and while it waits for its
status it is the oldest sector in framing. They assume a framing stage that
posts each sector within 4 clocks of its end and an interpolator that holds
off at most 2 clocks and ends within 3 clocks of its last raw beat, so the
full-size *X* and *Q* are checked only in simulation (``a_pass_progress``).
Tightening *X* by one clock makes the proof fail at step 20.

``make formal-replay-induct``, outside CI, tries the request and data
properties by induction with a 30-minute limit. It has not been run on
the current RTL, so those properties stand as bounded to depth 30.

Replay and retry tests
----------------------

The replay tests run a live sector through the buffer and predict the replay
pass from the model, fed the captured beats as one sector with the replay bit,
the captured tag and the alternate settings. Where a test says a pass
delivers a sector, the generator first checks that the model delivers the
written data, so the case is real. The testbench also watches the stream into
the front end (``frc_sb``) and out of it (``sfe_sb``), which gives the clocks
of every sector start and end, and checks the minimum gap between any two
sectors in every test.

A live-record monitor checks every raw beat offered to ``crb_itp`` in every
replay pass. The head model keeps the codes and the applied phase steps of
each beat it drives with the gate high, and the monitor finds the captured
sector there by its codes. The difference between ``frc_raw_live`` and
``frc_slew_live`` must then equal the head model's step difference between
the beat that the word keeps and the slew beat, by the rule of Live phase
record in the interface specification. The recorded slew beat must be the
beat that the head model sampled with the word of the latest
``tr_slew_done`` clock that falls in the capture. A mismatch fails the
test. ``XLIVE n`` in a stimulus file also
fails unless at least *n* passes and slew beats were checked with no
mismatch and no pass was left unmatched or ambiguous. Beats of the last word of
a pass that is cut short are not checked, because the capture's length is not
known then. With the head model's record moved by one clock, or the slew word
mapped one clock early (deliberate test bugs in a copy of the testbench),
``retimed_lock`` fails on most offered beats or on all five slew beats.

``XRPLLOCK`` arms the lock check of the next replay pass, and
``XRPLLOCKCHK`` fails unless that pass met both halves of the lock rule
from the lock symbol of the judged sector to its end. The two halves fail
as check kinds of their own (``replay_decisions`` and ``replay_phase``).
A preamble that ends at the lock symbol leaves no decision to compare, and
then the phase half alone is judged. That symbol is 256
in ``retimed_lock`` and ``TR_SWITCH`` in ``retimed_seed_kept`` and the tests
of passes without a seed. The preamble decisions must be right at
the symbol offset that fits them best. For the phase, the testbench
rebuilds the sampling instant of every replayed sample from the ports of
``crb_itp`` and ``crb_tr``:

- ``h[m]`` is ``tr_itp_phase`` three clocks before beat *m* is on
  ``itp_data``, and ``a[m]`` is formed from the ``frc_raw_live`` values
  offered in the pass and the slew beat and its live phase, by the
  de-rotation rule. ``phi[m]``, the slips and ``b[m]`` follow by the rules
  of Sample indexing and phase. A held pass has ``phi[m]`` = 0.
- Lane *l* of beat *m* is read at captured position
  ``b[m] + l + (phi[m] >> 2) / 32``. The head model's record of the sector
  whose codes the pass read gives the written instant of the two raw samples
  around it, and the instant is interpolated linearly between them.
- The phase of replayed symbol *j* is that instant less *j*. Its settled
  value is the mean from the lock symbol on, and the worst excursion from it
  must be at most 0.1 UI.

The captured sector is found by its codes, so ``retimed_noseed_next``, which
judges the decisions against the sector after the capture, takes the phase
from the captured one. Positions past the end of the head record (tail beats
with no track under the head) take its last slope over 64 samples, and the
count of such positions is printed. Every judged pass prints its settled
phase and worst excursion, and ``REPLAY LOCK SUMMARY`` gives the worst of a
test.

The rebuild was checked with deliberate test bugs and a probe on copies of
the testbench and the RTL. None of them is part of the suite, and they were
not repeated on the current RTL:

- With ``ALT_TR_MODE`` set to held in ``retimed_lock``, the rebuilt phase of
  every symbol of the five held passes equals the live record of its
  capture exactly.
- With 16 steps (0.125 UI) added to ``h[m]`` from beat 100 on, all five
  passes of ``retimed_lock`` fail the phase half, while their decisions
  stay right from symbol 256.
- With mutant M073 (the sign of the frequency estimate's lead) applied to a
  copy of the RTL, the +1,000 ppm pass of ``retimed_noseed_next`` misses
  the phase half with no preamble decision error, and fewer passes of
  ``retimed_noseed_ppm`` meet the phase half.
- A probe took the phase of each replayed preamble beat from its own
  front-end output by the zero-phase-start DFT and compared it with the
  rebuilt phase in means of 8 beats. On held passes, where the rebuilt
  phase is the head model's record, and on retimed passes the difference
  stayed within the error of the DFT itself, a few hundredths of a UI, so
  the probe cannot resolve a rebuild error below that.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``replay_stale_tag``
     - LOCK and REPLAY rejected on an empty buffer and with the tag of a
       sector overwritten at the minimum gap (``BUF_ERR.TAG``,
       ``CMD_ERROR``, ``CNT_CMD_ERR``), then the held sector replayed
   * - ``replay_lock_capture``
     - LOCK during the capture holds that sector, the next live sector is
       not captured, REPLAY delivers the locked sector, RELEASE frees it
   * - ``replay_pass``
     - replay with alternate gain and offset, replay flag and tag on every
       beat, ``SECT_STATUS.REPLAY``, ``REPLAY_DONE``, ``CNT_REPLAY``, and a
       REPLAY accepted during the capture that runs after it
   * - ``replay_busy_release``
     - RELEASE and REPLAY rejected with ``BUSY`` while a replay is pending
       and while it runs, CANCEL with nothing pending, CANCEL of a pending
       replay then RELEASE, the next capture
   * - ``replay_overflow``
     - read gate held past 5,120 beats with a REPLAY and a LOCK accepted
       during the capture: both cancelled, ``OVERFLOW`` and ``CANCELLED``,
       the interrupt, Invalid, no pass, the live sector delivered. Then an
       overflow with no command, and a capture that fits
   * - ``replay_gap``
     - a live sector entering the front end exactly 8 clocks after a
       replay's last beat (not late), and one whose gate rises 5 clocks
       inside the gap (late start, 5 beats dropped, correct data)
   * - ``replay_preempt``
     - a live gate during a replay after its first decoder beat: the pass
       ends with ``dec_last`` and ``dec_abort``, ``SECT_STATUS.ABORT``, the
       request is not pending and a CANCEL has no effect until that status
       is posted and is pending after it, the live sector runs late, the
       rerun delivers the whole sector once, two passes enter the front end
   * - ``replay_preempt_pad``
     - a live gate after the replay's last decoder beat, during its pad:
       no abort, nothing pending, no second pass. With ``AUTO_RELEASE`` the
       buffer is Held after such a cut
   * - ``replay_commit_drained``
     - a REPLAY and a COMMIT waiting for the same drained clock: the commit
       first, the pass with the new sector length
   * - ``replay_auto_retry``
     - a sync miss auto-locked and retried with ``ALT_SYNC_TOL`` while a
       COMMIT is pending: the commit first, then the pass that finds the
       mark
   * - ``replay_lock_after_next``
     - a sync miss followed by a sector at the gap: the first is locked,
       the second's capture discarded
   * - ``replay_gate_at_start``
     - the gate sampled high in the clock a pending replay would start, and
       one clock earlier: the live sector runs, not late and not aborted,
       and the pass follows it
   * - ``replay_reset``
     - ``rst_n`` in mid-capture and in mid-replay, an APB read in the first
       clock after each, the buffer Empty, no pass after the reset, then a
       capture and replay
   * - ``replay_held_exact``
     - a held replay of a noisy sector gives the same front-end output, beat
       for beat (``XHELD``, against the block's own live pass), and the same
       decoder beats as its live pass, which the model predicts
   * - ``replay_tag_skip``
     - 260 live sectors with tag 1 locked: the tag counter skips 1, and a
       REPLAY of tag 1 replays the locked sector
   * - ``regmap_timing``
     - reset values, writable bits and byte strobes of ``TR_LOCK``,
       ``ALT_TR_MODE``, ``ALT_TR_GAIN_ACQ``, ``ALT_TR_GAIN_TRK`` and
       ``ALT_SPAN``, their commit, and the new status bits clear at reset
   * - ``buf_lol_carry``
     - closed loops, 400-byte sectors, ``FLT_AUTOLOCK`` without the
       loss-of-lock kind, automatic ``ALT_TR_MODE``: a clean sector B
       captured after a sector A that lost lock at a 4 UI ramp, at the
       minimum gap and after A's status (A held with ``LOCK_LOST``), has
       ``LOCKED``, ``LOCK_LOST`` clear and a held replay with every bit
       right. Controls: A clean (the same), and B losing lock itself
       (``LOCK_LOST`` and a retimed replay)
   * - ``release_at_capture_end``
     - a LOCK during a capture and a RELEASE swept over nine clocks around
       the capture end: every case Held with no ``BUF_ERR`` and no
       command error counted. Control: the LOCK alone ends Locked
   * - ``lock_at_capture_start``
     - a LOCK of the held sector swept over nine clocks around the start of
       the next capture: every case Locked with the held sector's tag, no
       ``BUF_ERR``, and a LOCK of the new sector's tag rejected
   * - ``commit_between_preempt_rerun``
     - a held pass cut by a live gate, with ``SECTOR_BYTES`` and
       ``ALT_FE_GAIN`` committed while the live sector is in flight, once
       before the cut pass has posted its ``ABORT`` status and once after
       it with the rerun pending: the commit comes before the rerun starts
       and the rerun has the committed length and gain. Then a retimed pass
       cut the same way with the held ``ALT_TR_MODE`` committed: the rerun
       runs held with every bit right
   * - ``cancel_at_pending_start``
     - a REPLAY during a capture and a CANCEL with its access phase one to
       three clocks before the clock the pass would start: no pass, Locked,
       nothing pending, no ``BUF_ERR``. One or two clocks after that clock:
       the pass runs complete and the CANCEL has no effect
   * - ``alt_write_during_pass``
     - closed loops, a clean 400-byte capture at 200 ppm, retimed
       ``ALT_TR_MODE``: the held mode, gain shifts of 0 and spans off
       written during the capture and again during a retimed pass, and
       read back. The pass in flight and the next one stay retimed with
       every bit right. After a COMMIT two passes run held, the retimed
       values written during the first, and after the next COMMIT the pass
       is retimed again
   * - ``shadow_write_at_commit``
     - a ``SECTOR_BYTES`` write with its access phase from two clocks
       before to two clocks after the clock a pending commit is applied:
       an earlier write is copied, one in that clock or later is not, and
       its length applies after the next COMMIT
   * - ``preempt_blank_close``
     - ``FLT_DROP`` with *T* = 1 and a locked capture whose last 12 beats
       fade to 5 %, replayed once in full. A held pass started in the first
       drained clock after a live sector is cut by a gate 1, 3 or 6 clocks
       later, before its first beat: it enters the front end as one beat of
       zero codes with no full-scale flag (``XBLANK``), gives no decoder or
       abort beat, posts ``ABORT`` and ``REPLAY`` with no sync miss, fault
       kind, ``FAULT`` or span overflow, and leaves ``CNT_FAULT``,
       ``CNT_REPLAY``, the ``FAULT`` and ``REPLAY_DONE`` interrupts and the
       buffer's span count alone. The late live sector and the rerun are
       checked against the model
   * - ``command_clock``
     - 64-byte sectors with one access or read placed in an exact clock and
       in the clock next to it: ``CNT_SECTORS`` and ``DRAINED`` change 78
       clocks after the last beat enters the front end, and ``BUF_STATUS``
       shows Capturing from the clock after the first beat enters it. A
       LOCK of the new sector's tag in that first clock is rejected with
       ``TAG`` and one clock later accepted, and a ``CTRL`` write setting
       ``CAPTURE_EN`` in that clock misses the sector, one clock earlier
       captures it. A REPLAY of a drained held sector with its access phase in clock *a*
       reads back pending and Locked in *a* + 2 and Replaying in *a* + 3.
       A CANCEL reaching the buffer in the clock a pending replay would
       start withdraws it, one clock later the pass runs. A RELEASE in the
       clock of a sync miss's auto-lock loses, one clock later it unlocks.
       With ``AUTO_RELEASE`` a LOCK in the clock before the pass's last beat
       enters the front end wins, one clock earlier the sector ends Held.
       With ``AUTO_RETRY`` a REPLAY or RELEASE in the clock a sync miss
       makes its replay pending is served by that replay or changes
       nothing, and one clock later it is rejected as busy. A CANCEL then
       or one clock later withdraws the replay, and two clocks later the
       pass runs

The eight tests from ``buf_lol_carry`` to ``preempt_blank_close`` are written
by ``dv/tb/gen_races.py`` (``dv/tb/races.mk``), and ``command_clock`` by
``dv/tb/gen_cmdclock.py`` (``dv/tb/cmdclock.mk``). A command reaches the
buffer in the clock after the access phase of its write. The two command
races sweep the write so that it reaches the buffer from four clocks before
to four clocks after the race clock. Every case of a sweep has the same
expected outcome.

A CANCEL at the start of a pass and a shadow write at a commit have
different outcomes on either side of the race clock. Both sweeps are timed
from the first drained clock that ``WDRAIN`` measures, in which a live gate
holds a pending pass off (``replay_gate_at_start``) and a pending commit is
copied (``commit_with_gate_rise``). A shadow write is in the shadow from the
end of its access phase, so the write whose access phase falls in the clock
of the copy is the race, and the outcome of every offset in that sweep is
fixed.
The CANCEL with its access phase one clock before the start clock reaches
the buffer in the start clock and withdraws the replay. The one with its
access phase in the start clock is not played there, and ``command_clock``
plays it. The cases of
``alt_write_during_pass`` see the timing mode through
``SECT_STATUS.RETIMED``. Its gain and span writes are checked by their
readback and by the pass's data only, because a clean capture records no
span.

The fault tests with the loops off take their expected decoder beats, fault
kinds and status from the model's fault detectors (``fault_model.py``:
saturation, asperity and dropout from the front-end measures, the erase
masks, the erasure guard, the span overflow, and in a replay pass the spans
recorded by its live pass from their lead). They run with ``FLT_TA_COMP``
and ``ALT_FLT_TA_COMP`` clear, because the model has no asperity mode of the
baseline estimate. That mode is exercised by ``fault_recovery`` only. The
closed-loop and retimed tests run on the Lorentzian head model and count the
decoder bits against the written data, because the model has no loops.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - What it checks
   * - ``fault_saturation``
     - full-scale runs at two window settings, erasures bit-exact with the
       model, the fault kind, ``FAULT``, ``CNT_FAULT``, then a clean sector
   * - ``fault_dropout``
     - dropouts at two positions flagged from their first low beat, every
       wrong bit erased, then a clean sector
   * - ``fault_asperity``
     - asperities of the specified model (rise in 8 symbols, 500-symbol
       decay) at three data positions, bit-exact with the model
   * - ``fault_ta_sync``
     - an asperity during the sync mark: the live pass misses the mark, auto
       retry with ``ALT_SYNC_TOL`` and the alternate asperity thresholds finds
       it and delivers every unerased bit right
   * - ``fault_recovery``
     - closed loops, asperities of 48 and 64 codes at three data positions:
       from 64 symbols after the asperity ends the tentative decisions and
       the decoder bits are right and the sampling phase stays within 0.1 UI
       of its settled value
   * - ``asperity_lol_recovery``
     - The recovery target with every fault, lock and timing register at
       its reset value, so loss of lock is armed. 32 live 512-byte sectors
       on the loop channel (64 symbols of pad) at -21 ppm, each from a
       start phase drawn within 0.5 UI either way, with ``FE_BLW`` =
       0x108 and ``ADAPT_START`` = 0. An asperity of 40 codes starts at a
       data symbol drawn from 1,000 to 1,150, rises over 8 symbols, decays
       with a 300-symbol constant and ends below 10 % of the preamble
       peak. Bits up to 64 symbols before the asperity must be right. From
       64 symbols after its end the tentative decisions must be right and
       the sampling phase within 0.1 UI of its settled value, and from 66
       symbols every decoder bit must be right and unerased. The erasures
       are not judged in the lanes of the byte that holds symbol 66.
   * - ``asperity_lol_recovery_blw_off``
     - The same checks with the baseline loop off (reset ``FE_BLW``), on 12
       sectors with asperities of 48 and 64 codes and a 500-symbol decay.
   * - ``asperity_spread_recovery``
     - The checks of ``asperity_lol_recovery`` and no loss of lock in
       ``SECT_STATUS`` or the interrupt status, on 24 sectors with the
       asperity earlier in the data. Its start is drawn once from each of
       24 equal slices of data symbols 350 to 770, and the slices alternate
       between two operating points: start phase 0, where each transition
       lies midway between two samples, and -0.5 UI, where each transition
       is sampled at its peak, with the FIR table and ``TR_ZPS_TARGET`` of
       that phase. Each point plays 12 sectors with offsets drawn once from
       each of 12 slices of -200 to +200 ppm in shuffled order, and start
       phases drawn within 0.5 UI either way of the point.
   * - ``asperity_spread_retimed``
     - 12 captures with the same asperity at data symbols 762 to 770, 735
       and 516 (-40 to -196 ppm), six at each operating point, replayed
       with ``ALT_TR_MODE`` retimed and every alternate register at reset.
       The live pass is logged and not judged. The retimed pass must
       deliver every byte, report a retimed pass with the mark found and no
       loss of lock, and meet the decoder-bit checks of
       ``asperity_lol_recovery``. The replay lock check judges it from 64
       symbols after the asperity ends to the end of the sector: the
       tentative decisions at the offset that fits best and the sampling
       phase within 0.1 UI of its settled value.
   * - ``fault_dropout_loops``
     - closed loops at 200 ppm, a 400-symbol dropout at two positions: every
       wrong bit erased, no erasure further than 48 symbols from the dropout,
       the dropout kind and ``FAULT`` in the status, then a clean sector with
       no wrong or erased bit. Loss of lock is kept out of reach.
   * - ``retimed_lost_lock``
     - 200 ppm from +-0.5 UI, an 800-symbol defect that inverts and clips
       the signal at three positions (the last ending 300 symbols before the
       end of the data), five seeds. The live pass flags it as saturation
       without freezing timing, and loss of lock has its reset settings.
       Checks: the live pass has ``LOCK_LOST``, the loss-of-lock kind,
       erasures to the end of the sector and wrong bits further than 96
       symbols from the defect. The automatic auto-retry runs retimed, no
       unerased bit of the replay is wrong, and every erasure lies within
       the recorded spans with lead and guard. The testbench derives the
       spans from the played codes by the saturation rule (checked against
       ``SPAN_COUNT`` and ``SPAN_OVERFLOW``), widens each by the span lead,
       the guard and nine captured samples per replayed beat, and maps the
       captured positions to written symbols through the head model's phase
       record, with one symbol each way for rounding.
   * - ``retimed_lock``
     - retimed passes of clean captures at -0.5 to +0.5 UI, loss of lock
       out of reach: both halves of the lock rule from symbol 256, every
       data bit right and none erased, ``RETIMED`` and ``LOCKED``
   * - ``retimed_ppm``
     - +1,000 and -1,000 ppm with a 400-symbol defect near the end, as
       ``retimed_lost_lock`` with loss of lock out of reach, so the live
       pass only has to report ``LOCK_LOST``
   * - ``retimed_six_defects``
     - six dropouts of 12 beats, 50 beats apart, with ``FLT_SPAN_MERGE`` at
       8 so that none merge, loss of lock out of reach: ``SPAN_OVERFLOW`` and
       four spans, erasures of the live and the retimed pass only within 48
       symbols of the six defects. Wrong bits that are not erased are allowed,
       because the replay's own detector flags the two unrecorded dropouts only
       after their first low beats.
   * - ``retimed_auto_mode``
     - automatic mode runs held for an asperity sector that kept lock and
       retimed for a lost-lock sector
   * - ``retimed_preempt``
     - a retimed pass cut by a live gate, the abort beat, the rerun's data
       right with no erasure
   * - ``retimed_reset``
     - ``rst_n`` in a retimed pass, an APB read in the first clock, no pass
       after the reset
   * - ``held_acquisition_limit``
     - held replays of clean captures with a lock threshold of 65,535, so
       that the lock comes with the eighth used error, and an acquisition
       limit of beat 38: by the held schedule (acquisition from beat 16)
       neither the live nor the held pass may lose lock, and the held pass
       is bit-exact with its live pass (``XHELD``) with ``LOCKED`` set. A
       pass on the retimed schedule would acquire from beat 31 at the
       earliest and miss the limit.
   * - ``fault_lock_lost``
     - closed loops, a 4 UI phase ramp over 400 symbols from data symbol
       1,000, loss of lock at its reset settings: the erased bits run from
       65 beats ahead of the declaration to the end of the sector with none
       before, then a clean sector. With the reset mask the LMS, gain and
       baseline readbacks hold between beats 320 and 440 and the frequency
       moves. With a mask that only erases, some LMS coefficients move there.

The replay tests with the loops off set ``ALT_TR_MODE`` to held. The clock
checks have limits that follow from watching the ports and the front-end
stream:

- ``replay_commit_drained`` and ``replay_auto_retry`` compare the clock in
  which ``COMMIT_PENDING`` falls with the first clock of ``REPLAYING``, so a
  pass that started in the commit clock itself and showed ``REPLAYING`` one
  clock later would not be caught.
- In ``replay_preempt`` and ``replay_preempt_pad`` the number of dropped
  preamble beats of the live sector is not predicted, so its sync position
  is not compared. Its data and late-start status are.
- ``preempt_blank_close`` takes the same six dropped beats for its late
  sector, whose 128-symbol preamble keeps the data independent of that
  number. Its decoder beats and ``CNT_LATE_START`` are compared, its
  status and sync position are not. The test cuts held passes only. The
  model flags a one-beat pass of zero codes as a dropout under its
  ``FLT_DROP``, which the generator asserts, but whether the detectors
  judge the close beat is seen at the top level only through the status,
  the counters and the interrupt, and otherwise by the bound checker's
  ``a_blank_no_fault``.
- The rebuilt phase of a replay pass assumes that ``crb_itp`` applies the
  phase, slips and de-rotation of its specification, which ``test-itp``
  checks bit for bit against the model but the top-level tests do not. It
  also takes row ``phi[m] >> 2`` of the coefficient table as an exact delay
  of that many 1/32 samples, so the table's own delay error is not in the
  measured excursion. The captured sector must start at beat 0 of a
  modelled sector, so a pass of a late-start capture cannot be judged and
  fails the check.
- In the closed-loop tests an asperity ends at a sample index, which can
  differ from the written symbol by the settled phase, so decoder bits are
  judged from 2 symbols after the 64.
- ``fault_recovery`` runs outside the conditions of the recovery target.
  Its fault settings are the quiet ones with ``FLT_TA`` at 200 and 100, so
  the loss-of-lock detector is off, ``ADAPT_START`` keeps its reset value,
  and it plays one start phase (+0.25 UI), one offset (100 ppm) and one
  decay (500 symbols). It does not measure the target.
- Apart from ``fault_lock_lost``, which reads the loop readbacks during a
  loss-of-lock freeze, these tests see the freeze of the loops only through
  its effect on the decisions and the phase.

Coverage
--------

``make coverage`` builds the top-level testbench and the unit testbenches of
``crb_itp``, ``crb_vit`` and ``crb_fdts`` once more with Verilator's line and
user coverage (toggle coverage off), runs them with the tests and seeds of
``make test`` and merges the counters with ``verilator_coverage``. The Viterbi
BER sweep is not run. Only the files of ``rtl/crb_rdc.f`` are measured, and
the cover properties of the bound checkers are the cover points. A test
that fails on anything but its listed kinds fails the target and its
counters are dropped. A known failure that fails exactly its listed kinds
ends with ``$finish`` in this run (``+keep_counters``), so its counters are
merged with those of the passing tests. A run that leaves no counter file
and a data or report line that cannot be parsed fail the target.

We count as follows:

- a line is a source line to which Verilator maps a coverage point, as in
  the lcov file of ``verilator_coverage --write-info``, and it is covered
  when any of its points counted;
- a branch is one arm of an ``if``, ``else if``, ``else``, ``case`` item or
  ``?:`` as Verilator 5.052 places its points, including the implicit else
  of an ``if`` that has none;
- a cover point is one cover property, hit when any of its instances
  counted. A property bound more than once (``crb_stream_sva`` on five
  boundaries, the engine checker on every Viterbi engine) is one point.

The targets are 90 % of lines, 90 % of branches and every cover point hit.
The figures of ``make coverage`` are in the README (Measured results).

The report in the build folder (``cov/report.txt``) gives the figures per
file, ``cov/uncovered.txt`` lists every uncovered point with its source line,
and ``cov/annotate`` holds the sources annotated by ``verilator_coverage``.
No measure is listed as a known unmet one (``COV_KNOWN_UNMET`` in
``dv/cov/cov.mk`` is empty), so a missed target fails the run.

One point is excluded in ``dv/cov/exclusions.txt``: the implicit else of the
coefficient test in the write case of ``crb_regs_set``. A write reaches that
case only when the block's own decode of the same address hit, which it does
for the listed registers and the coefficient words alone. Each row gives the
exact text of its line and a reason, and the run fails when a row's text is
gone or the row matches no point.

The uncovered points fall into a few groups:

- saturation at a rail that no test reaches, in the asperity baseline
  estimate, gain and baseline accumulators of ``crb_sfe``, an LMS
  coefficient of ``crb_eq_lms``, the saturation count and dropout run of
  ``crb_frc_fault``, the span beat index and span floor of
  ``crb_frc_fault_span`` and the lock magnitude of ``crb_tr``;
- a zero saturation window or dropout time in the fault registers;
- in ``crb_sync``, a zero ``SECTOR_BYTES`` and short sectors that end in
  particular lanes, and in ``crb_sync_search`` the beat count limit;
- in ``crb_frc_buf``, a capture that ends in the clock its slew beat or
  frequency seed is taken, a waiting capture whose span record arrives in
  the clock it is taken, and the discard of a waiting capture that owns a
  frequency seed; in ``crb_frc_fault_span``, a merge of a run whose first
  beat was moved back; and in ``crb_frc_seq`` a LOCK while the next tag
  already equals the locked one.

The cover point ``c_drift_fallback`` marks an estimate made after a frozen
pair, and ``c_drift_forced`` one made from pairs taken as free at the set
point, which ``retimed_own_frozen_preamble``, a listed known failure, is
written to reach. Like every cover point they are counted over the merged
top-level tests, which include the listed known failures, so a hit does
not show that a passing test reaches them.

The instrumented models are compiled at -O1. ``COV_JOBS`` top-level tests
run at a time, by default as many as the machine has cores (``JOBS``).
``make ci`` runs ``make coverage`` in the same build folder as ``make test``,
in a pool of ``JOBS`` slots with the test targets, ``make elab``, the two
proofs and the mutants.

Release tests
-------------

These tests cover the cases of the release review (from row 24 of the
design review). The ones that are listed known failures are named with
their figures in the README (Measured results and Known issues).

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``spans_follow_1``, ``spans_follow_8``, ``spans_follow_64``,
       ``spans_follow_79``
     - A 300-byte sector with a 24-beat dropout and auto-lock on dropout,
       then a captured sector of 1, 8, 64 or 79 beats at the minimum gap.
       The first sector auto-locks with ``SPAN_COUNT`` 1, the later capture
       is discarded, and a held replay is bit-exact with the model and
       erases from the span's lead.
   * - ``spans_short_next``
     - The same case with B of 1, 8 and 79 beats, and a fourth case with
       dropout out of ``FLT_AUTOLOCK``, where B waits, becomes held with no
       spans, A's REPLAY is rejected and B's replay flags nothing of A's
       span.
   * - ``random_spans``
     - 16 rounds of a sector with up to five dropouts and a saturation run,
       then a sector of 1 to 79 beats at the minimum gap, captured or not,
       some with a dropout of their own. The held sector's state, tag,
       ``SPAN_COUNT`` and ``SPAN_OVERFLOW`` follow its own spans and fault
       kinds against a random ``FLT_AUTOLOCK``, with ``FLT_SPAN_MERGE``
       drawn from 0, 8 and its reset value in each round.
   * - ``spans_asperity``
     - Asperities of the specified model at ``FLT_TA`` 400/200 and the reset
       ``FLT_SPAN_MERGE``. Forty sectors that raise no fault by themselves
       each get one 64-code asperity, and each must record exactly the one
       span of the model. The model needs a merge distance of 40 for one of
       them, and 3 of the 40 record two spans at 8 (the note at the head of
       the test's stimulus, written by ``gen_top.py``). Two pairs of a 64-code
       and a 48-code asperity, whose spans lie 52 and 28 beats apart,
       record two spans and one. Held replays of the 40-beat case and both
       pairs are bit-exact from the recorded spans' lead.
   * - ``adapt_start``
     - ``ADAPT_START`` reset value, writable bits, strobes and commit with
       the gate high. With a start at symbol 2,000 the gain, baseline and
       coefficient readbacks keep their start values before beat 250 and
       move afterwards while timing runs. A start of 0 adapts early, a start
       past the sector's end moves nothing, and a held replay pass keeps the
       same start.
   * - ``eq_delay_long``
     - 4,864-byte sectors on the loop channel at 24 dB with the reset adapt
       mask and ``EQ_LMS`` = 0x18, at +200 ppm from +0.25, +0.5 and -0.5 UI
       and at -200 ppm from -0.25, +0.5 and -0.5 UI. The centroid of
       ``RB_COEF`` at beats 1,000 to 4,000 and after the sector stays within
       0.25 tap of the table's, the sampling phase within 0.1 UI of its
       settled value from symbol 256 to the end of the sector (the lock
       rule), and the data are exact. Two more sectors under the first two
       conditions, with every tap adapting, are reported and not judged.
   * - ``lms_source_reset``
     - After a reset with ``EQ_LMS`` [5] set and adaptation off (disabled,
       or enabled with an empty mask), two sectors deliver the model's data
       and ``RB_COEF`` reads the reset table, or the table committed before
       the first sector. With adaptation running on the loop channel, the
       first sector after a committed table reads that table at beat 16,
       and the next sector, after no commit and then after a commit without
       a coefficient write, reads at beat 16 the values the sector before
       left. Each sector moves at least one coefficient, so the adapted
       values differ from the table at least after the first sector.
   * - ``lms_source_replay``
     - ``EQ_LMS`` [5] and ``ALT_EQ_LMS`` [5] set, adaptation off. A table
       committed while a replay waits for the capture to drain is applied
       before the pass, and ``RB_COEF`` reads it after the pass. A table
       committed during a pass leaves the pass and ``RB_COEF`` on the old
       table until the pass ends, and the next live sector starts from the
       new one. Decoder beats come from the model with the active table.
   * - ``freeze_alignment``
     - Saturation on beats 150 to 269. With a holdoff of 96 every readback
       holds from beat 174 to past beat 293 and moves afterwards. With a
       holdoff of 4, ``RB_GAIN`` 24 beats after the release stays within 4
       LSB of its frozen value, and a control sector without the gain freeze
       moves it by more.
   * - ``loop_reset_faults``
     - Two clean 4,096-byte sectors through the closed-loop head model with
       every fault register at its reset value raise no fault, lock and
       deliver the written data.
   * - ``retimed_slip_limit``
     - 4,864-byte sectors with a 1,024-symbol preamble and a 112-symbol pad
       at +1,000 and -1,000 ppm, the live loop off and the word turning at
       -500 and +500 ppm. The live pass misses an inverted mark and the
       retimed replay delivers every byte with no erasure.
   * - ``retimed_slip_short_pad``
     - The same passes on 2,048-byte sectors with the tests' usual 24-symbol
       pad, where the track goes on under the head after the gate. At
       -1,000 ppm the pass slips forward and reads the last written symbols
       from the capture's tail, and every byte comes out with no erasure.
       The captures offer no frequency seed, so both passes take *F* from
       the drift between two preamble pairs.
   * - ``retimed_tail_next``
     - Two 2,048-byte sectors at -300 ppm with the live loop on, the second
       entering 8 clocks after the first one's last beat, so that its first
       beats fill the first one's tail. The first is locked while it is
       captured. Both decode live with no erasure, and the retimed replay of
       the first delivers every byte.
   * - ``retimed_tail_start``
     - The same pair with the first sector unlocked, so the second is
       captured from slot 3 of the word the first one's tail reached and
       becomes held. A retimed and a held replay of it deliver every byte,
       and the live record monitor checks its words from that slot.
   * - ``retimed_tail_buffer_end``
     - Retimed replays of captures that end at the end of the buffer. A
       sector of 5,117 beats keeps a 3-beat tail and its pass has all its
       beats. A sector of 5,120 beats keeps no tail, so its pass ends one
       beat early, inside the pad. Both deliver every byte.
   * - ``retimed_noseed_ppm``
     - 23 retimed passes of 2,048-byte sectors captured with the live loop
       off, so that no seed is offered, at -1,000, -500, 0, +500 and
       +1,000 ppm. The sectors start up to 0.48 UI either way, with live
       zero-phase start on or off, and each has its own noise seed and
       data. Every pass must deliver every byte with no erasure, decide the
       preamble right from ``TR_SWITCH`` on (``XRPLLOCK``), and post
       ``LOCKED`` with no fault kind, while ``FLT_LOL`` keeps its reset
       value and ``IRQ_STATUS.LOCK_LOST`` stays clear. The sampling phase
       must stay within 0.1 UI of its settled value from ``TR_SWITCH`` on.
   * - ``retimed_noseed_zps_off``
     - The same checks on six captures at +1,000 and -1,000 ppm, replayed
       with ``ZPS_EN`` = 0, so the pass makes no first move and moves its
       phase only with the estimate's second move.
   * - ``retimed_seed_kept``
     - Captures at +1,000 and -1,000 ppm with the live loop on, so that a
       seed is offered, under the checks of ``retimed_noseed_ppm``. In the
       first the live integral shift is 31 and ``TR_FREQ`` is -33,554,
       so ``RB_FREQ`` reads exactly that limit after the live pass and the
       seed is certain. The other two run the live loop at its reset gains.
   * - ``retimed_noseed_next``
     - A 1,024-byte sector at +1,000 or -1,000 ppm with the live loop and
       zero-phase start off, then the next sector at the nominal rate after
       7 gate-low clocks (the minimum gap). The first is locked during its
       capture, the second decodes live with no erasure, late start or
       fault, and the retimed pass of the first meets the checks of
       ``retimed_noseed_ppm``.
   * - ``retimed_noseed_short_preamble``
     - Retimed passes without a seed of 1,024-byte sectors whose preamble
       ends at ``TR_SWITCH``, at -1,000, -500, 0, +500 and +1,000 ppm, one
       of them with ``ZPS_EN`` = 0 in the pass. The slew beat *b* is 16
       with the live zero-phase start off, and with it on the test takes
       the latest slew beat, 19. Six passes end the preamble at
       8 x (*b* + 19) symbols (280 and 304), which leaves the 16-beat second
       pair below ``TR_SWITCH`` but not its move, so they estimate over 8
       beats.
       Six more with the same offsets and phases end it at 8 x (*b* + 31)
       symbols (376 and 400), long enough for the 16-beat second move to
       reach the samples below ``TR_SWITCH``. Every byte must come
       out with no erasure, and the pass must post ``LOCKED`` with no fault
       kind. No preamble symbol is left after ``TR_SWITCH`` for
       ``XRPLLOCK`` to compare, so it is not applied to these twelve
       passes. Two more passes, at 0 and +1,000 ppm, have a 256-symbol
       preamble with ``TR_SWITCH`` at 240, which allows an 8-beat estimate
       only, and must meet the same checks and ``XRPLLOCK``.
   * - ``retimed_noseed_freeze``
     - A four-beat dropout from the beat before a measured pair (*b* + 1 or
       *b* + 17, with *b* = 16), which the live pass records as one span
       (``SPAN_COUNT`` 1, the span that the fault model gives for the
       played codes). The pass freezes timing on it through the span with
       a lead of 2 beats, or in one case, with a longer dropout, through its
       own dropout fault. Five passes at 0 and +500 ppm, one with
       ``ZPS_EN`` = 0, must each deliver every byte, meet ``XRPLLOCK``
       from ``TR_SWITCH`` on and post ``LOCKED`` with the fault bit and the
       dropout kind.
   * - ``retimed_spare_fallback``
     - The second-pair freeze of ``retimed_noseed_freeze`` at small
       offsets, so that the pair 16 beats after the first free pair is
       frozen and the estimate completes on a later pair. Six passes with
       start phases, noise and data of their own, two each at 0, +200 and -200 ppm, one of each pair
       frozen through the span and one through the pass's own dropout
       fault, all with ``ZPS_EN`` set. The checks are those of
       ``retimed_noseed_freeze``.
   * - ``retimed_noseed_ends_early``
     - Passes of preamble-only captures of 12, 26 and 34 beats, which end
       before the first measured pair, between it and the pair 16 beats
       later, and inside that pair. Each posts a sync miss with
       ``LOCKED`` clear. With ``FLT_LOL`` [31:16] at its reset value none
       declares loss of lock, and at 20 the 26- and 34-beat passes do and
       the 12-beat one does not, with ``ZPS_EN`` set and clear in the pass.
       A complete pass then locks. Another is cut by a live gate near beat 28, between those pairs, and posts
       ``ABORT`` with ``LOCKED`` clear, and its rerun delivers every byte
       and locks.
   * - ``retimed_noseed_sweep``
     - The checks of ``retimed_noseed_ppm`` on 24 passes of their own,
       1,024-byte sectors at +500, -500, +1,000 and -1,000 ppm (six each)
       with start phases drawn within 0.48 UI either way, a 512-symbol
       preamble and the reset ``TR_SWITCH``.
   * - ``live_zps_loop_off``
     - Live 256-byte sectors at 0 ppm with ``LOOP_EN`` = 0. A sector with
       ``ZPS_EN`` = 0 and ``TR_PHASE`` 0x56 leaves ``RB_PHASE`` at exactly
       0x56, and the next, with ``ZPS_EN`` = 1 and ``TR_PHASE`` 0, must
       move the preamble to ``TR_ZPS_TARGET``. ``RB_PHASE`` must then hold
       a word in the window that the generator computes from the head
       model's codes of beats 2 and 3 at the previous word, the preamble DFT
       and the CORDIC bound of 5 x 2^-10 UI, and the sector must decode
       with no error and meet the lock monitor. The same follows with the
       word at 0 and ``TR_PHASE`` at 0x56, and a sector with ``ZPS_EN`` = 0
       after a move must again load ``TR_PHASE`` exactly.
   * - ``slip_declared``
     - Live 512-byte sectors on the loop channel at +0.3 UI and +150 ppm
       with the reset lock, loss-of-lock, mask and timing settings, each
       with one phase event in the data area: steps of 0.25, 0.4, 0.5, 0.6
       and 1.0 UI either way at data symbol 1,600, and ramps of one symbol
       either way over 100 beats. A sector without an event must stay
       locked with no erasure. In every case no bit may reach the decoder
       wrong and unerased, nothing more than 65 beats ahead of the event may
       be erased, and the status, byte count, counters and interrupts are
       read. The
       loss-of-lock bits are logged only, because either outcome is
       allowed.
   * - ``slip_after_coast``
     - The same sectors with a 30-beat dropout (``FLT_DROP`` 0x00020006) or
       overdrive (``FLT_SAT`` 0x0401) that freezes timing, alone and with a
       0.5 UI step either way in its middle, with the same checks.
   * - ``slip_erased``
     - Live 512-byte sectors on the loop channel (64 symbols of pad) with
       every fault, lock and timing register at its reset value, each at
       an offset drawn from -100 to +100 ppm and a start phase drawn within
       0.5 UI either way. A sector without a step comes first and must have
       no erasure. Then 16 sectors, four each with a step of +0.35, -0.35,
       +0.5 and -0.5 UI at a data symbol drawn from 1,200 to 2,400. No bit
       may reach the decoder wrong and unerased, every byte must be
       delivered after the mark, and no bit ahead of the reach of a
       declaration made at the step (65 beats, widened by the equalizer
       delay) may be erased, because a declaration cannot come before the
       step. The status is logged.
   * - ``slip_sweep``
     - The sectors and settings of ``slip_erased`` with 0.6 codes of noise:
       16 sectors, four each with a step of +0.35, -0.35, +0.5 and -0.5 UI
       at a data symbol drawn from 1,200 to 2,400, at offsets drawn from
       -100 to +100 ppm. Each must find the mark, deliver every byte with
       no wrong bit unerased, and post the loss-of-lock kind and
       ``LOCK_LOST``. A declaration cannot come before the step and erases
       the 65 beats ahead of it, so no bit ahead of that reach, counted from
       the step's beat and widened by the equalizer delay, may be erased.
   * - ``lol_clean_guard``
     - The same channel and settings with no step, at offsets drawn from
       -200 to +200 ppm and start phases within 0.5 UI either way, 12
       sectors at 0.6 codes of noise and 4 at 1.0 codes. Every bit must be
       right with no erasure, and no sector may post a fault kind,
       ``FAULT`` or an interrupt other than ``SECTOR_DONE``. The sectors at
       0.6 codes must also meet the lock rule. In both tests the generator
       stops with an error if the fault model flags a beat of a sector at
       any of four sampling phases, so only loss of lock can erase.
   * - ``slip_asperity_tail``
     - The channel of ``slip_sweep`` with the baseline loop on and
       ``ADAPT_START`` = 0, a 40-code asperity (8-symbol rise, 300-symbol
       decay) at data symbols 1,000 to 1,150, and 16 sectors with a step
       of +-0.5 or +-0.35 UI 450 to 850 symbols after the asperity starts.
       No bit may reach the decoder wrong and unerased, erasures may reach
       back a declaration's reach from the asperity, and the fault kinds
       and interrupts are read. Four sectors with the asperity alone come
       last and are held to the recovery target with no loss of lock.
   * - ``slip_half_ui``
     - 28 sectors of the ``slip_sweep`` channel with a step of +-0.5 UI at
       a data symbol drawn from 1,200 to 2,400, judged as ``slip_sweep``
       judges its steps.
   * - ``coast_no_false_lol``
     - Live 1,024-byte sectors with the reset lock, loss-of-lock, mask,
       holdoff and timing settings and a dropout (``FLT_DROP`` 0x00020006)
       or 6x overdrive (``FLT_SAT`` 0x0401) of 30, 100, 200 and 400 beats
       (three of 400) from beat 268, at +200 ppm from +0.3 UI and -200 ppm
       from -0.3 UI, and 200- and 400-beat overdrives at +150 ppm with every
       loop closed on the channel of ``loop_freeze``, each group after a
       sector without a fault. Every sector must post no loss of lock in
       ``SECT_STATUS`` or ``IRQ_STATUS``, be locked at its end, report its
       fault kind alone and deliver every bit right that it does not erase.
       Erasures must lie within the guard of a beat that the fault rules
       flag on the head model's codes at any of 16 sampling phases. A draw
       that these rules leave with a gap at any of them, or with a kind
       other than the fault's, is drawn again (at most four draws, each
       noted in the stimulus). Two 400-beat overdrive sectors are then
       replayed retimed with the reset alternate settings and must meet
       the same status checks, with erasures bounded by the recorded span
       (``XSPANCHK``).
   * - ``slip_half_ui_peak``
     - The 28 sectors and checks of ``slip_half_ui`` on the operating point
       that samples each transition at its peak. The channel phase is
       -0.5 UI plus a start drawn within 0.3 UI either way, and the model
       fits the FIR table (delay 3) and ``TR_ZPS_TARGET`` (0) at -0.5 UI.
   * - ``slip_asperity_tail_peak``
     - The 16 stepped and 4 clean asperity sectors and the checks of
       ``slip_asperity_tail`` on the peak operating point.
   * - ``lol_clean_guard_peak``
     - The 16 clean sectors and the checks of ``lol_clean_guard`` on the
       peak operating point, with start phases within 0.5 UI of it.
   * - ``asperity_recovery_peak``
     - 16 sectors of ``asperity_lol_recovery`` on the peak operating point,
       held to the recovery target. Each must also read the loss-of-lock
       kind clear in ``SECT_STATUS``.
   * - ``asperity_lock_spread``
     - The checks of ``asperity_spread_recovery`` at start phase 0 on 55
       sectors, each played after its own register setup (``FE_BLW`` =
       0x108, ``ADAPT_START`` = 0, ``TR_CTRL`` = 3, every fault, lock and
       holdoff register at reset). Offsets are drawn from -200 to +200 ppm
       and start phases within 0.5 UI either way. The first 15 sectors
       have the asperity at data symbols 380 to 920, where false
       declarations after the tail are most frequent, and are played in
       the order drawn because a declaration depends on the sectors before
       it. The other 40 take one asperity start from each of 40 equal
       slices of data symbols 150 to 2,700.
   * - ``asperity_tail_step``
     - The sectors and checks of ``slip_asperity_tail`` (the channel, the
       asperity at data symbols 1,000 to 1,150, steps of +-0.35 and
       +-0.5 UI 450 to 850 symbols after it starts) on 50 stepped sectors
       and 2 clean ones, each after its own register setup. The first 34
       (two runs of 23 and 11) are played in the order drawn, as in
       ``asperity_lock_spread``.
   * - ``asperity_tail_step_blw_off``
     - The same with the baseline loop off (``FE_BLW`` = 0x008) on 8
       stepped sectors, two of each step, with the step 600 to 720 symbols
       after the asperity starts, inside the longer window after an
       asperity. The 2 clean sectors must meet the recovery target with
       no loss of lock.
   * - ``coast_no_false_lol_peak``
     - The sectors and checks of ``coast_no_false_lol`` on the peak
       operating point.
   * - ``lock_many`` (``make test-lock-many``)
     - 202 sectors from -0.5 to +0.5 UI in steps of 0.01 UI at +200 and
       -200 ppm, each with its own noise seed and data, judged by the same
       lock rule as ``lock_target``. It is not in the coverage and mutant
       runs.
   * - ``retimed_frozen_pairs``
     - Captures with ``TR_CTRL`` = 0 (slew beat 16) and replays with
       ``TR_CTRL`` = 1, ``ALT_TR_MODE`` = 1 and ``TR_SWITCH`` 0x180 on the
       loop channel with 0.6 codes of noise, 512-byte sectors, a
       512-symbol preamble and 64 symbols of pad. Lane 3 is clipped at the
       full-scale rail of its own sign (+31 where the unclipped sample is
       at or above 0, -32 below) on beat 17 and every eighth beat after
       it, and ``FLT_SAT`` 0x0101, ``FLT_MASK`` 0x1E1F1F01 and
       ``FLT_HOLDOFF`` 0 make saturation freeze timing alone on those
       beats, so every pair that holds one of them is frozen. The recorded
       spans are off (``ALT_SPAN`` 0), and the other fault settings are at
       reset.
       Four passes each at -300 and +300 ppm, with start phases within
       0.4 UI either way, must deliver every byte with no erasure, meet
       ``XRPLLOCK`` from ``TR_SWITCH`` on and post ``LOCKED`` with the
       saturation kind and no other fault.
   * - ``retimed_short_estimate``
     - The channel and settings of ``retimed_frozen_pairs`` with no
       full-scale sample. Eight passes each of a 256-symbol preamble with
       ``TR_SWITCH`` 256 at -300 ppm, and of a 512-symbol preamble with
       ``TR_SWITCH`` 303 and 253 at -300 ppm and 251 at +300 ppm, so that
       every pass estimates over 8 beats. Start phases are within 0.45 UI
       either way, and the checks are those of ``retimed_frozen_pairs``
       without the saturation kind. Where the preamble ends at
       ``TR_SWITCH``, ``XRPLLOCK`` judges the phase half alone.
   * - ``retimed_spare_estimate``
     - The same with ``TR_SWITCH`` 0x180 and lane 3 clipped at the rail of
       its own sign on beats 33 and 34 alone, the pair 16 beats after the
       first free pair, so that the estimate cannot complete on it and
       completes on a later pair. Sixteen passes at +300 ppm.
   * - ``retimed_half_frozen_pair``
     - The same with ``TR_SWITCH`` 440 and lane 3 clipped at the rail of
       its own sign on beat 17 or on beat 18 alone, so that the first
       measured pair is frozen by one of its beats and the first free pair
       comes later. ``TR_SWITCH`` 440 leaves room for a 16-beat estimate
       from it. Two passes each at -300 and +300 ppm for each beat.
   * - ``retimed_frozen_preamble``
     - The channel, settings and checks of ``retimed_frozen_pairs`` with
       lane 3 clipped on beats 17, 25, 33 and 41 only, all before
       ``TR_SWITCH``. Every pair the
       estimate can use lies before it, and no sample that ``XRPLLOCK``
       judges or that carries the mark or data is clipped. Eight passes
       each at -300 and +300 ppm with start phases within 0.4 UI either
       way.
   * - ``retimed_span_preamble``
     - The clipping of ``retimed_frozen_preamble`` with ``ALT_SPAN`` and
       ``FLT_SPAN_MERGE`` at their reset values. The capture records one
       saturation span, beats 17 to 42, which the fault model confirms, and
       with its lead the pass freezes timing from beat 15 to 42. Only the
       clipped beats freeze the estimate, so the 16-beat estimate still
       lands before ``TR_SWITCH``. Every byte must be right, no data bit may
       be erased, and the status must carry the saturation kind and
       ``FAULT``. Eight passes each at -300 and +300 ppm
       (``dv/tb/gen_trspan.py``).
   * - ``retimed_own_frozen_preamble``
     - The channel and settings of ``retimed_frozen_pairs`` with lane 3
       clipped at the rail of its own sign on beats 17, 19, ..., 47, so
       that saturation freezes timing on beats 17 to 48 and every pair up
       to *B* - 1 = 47 has a frozen beat. The generator confirms with the
       fault model that saturation alone is active, on exactly those
       beats. A live pass of such a sector at 0 ppm with the loop and
       zero-phase start on must deliver every byte with no erasure and
       post ``LOCKED`` with the saturation kind. Four retimed passes each
       at -300 and +300 ppm (start phases within 0.4 UI either way, the
       first of each offset beyond 0.3 UI), and one at each offset on the
       peak operating point after a live pass of its own, must deliver
       every byte with no erasure, meet ``XRPLLOCK`` from ``TR_SWITCH`` on
       and post ``RETIMED`` and ``LOCKED`` with the saturation kind
       (``dv/tb/gen_trownfreeze.py``).
   * - ``retimed_own_frozen_variants``
     - The settings of ``retimed_own_frozen_preamble`` with eight other
       patterns that freeze a beat of every pair up to *B* - 1 and none
       after beat 48: the negative rail on another lane on even beats,
       lane 3 on every beat, lanes 3 and 5 on odd beats with ``FLT_SAT``
       0x0101 and 0x0102, from beat 16, to beat 46, every fourth beat with
       a four-beat window, and with ``FLT_HOLDOFF`` 7. The generator
       confirms the saturated beats with the fault model and with its own
       coding of the detector's rule, and that no other fault is active.
       Each retimed pass at -300 or +300 ppm (14 in all, on both operating
       points) follows a live pass of its pattern at 0 ppm that must
       deliver every byte, and is judged as in
       ``retimed_own_frozen_preamble`` (``dv/tb/gen_trownvariants.py``).
   * - ``live_freeze_acquisition_end``
     - Live passes at 0 ppm with ``TR_CTRL`` 3 and ``TR_SWITCH`` 384 whose
       lane-3 clipping on odd beats makes saturation freeze timing from
       beat 17 to a beat from 34 to 48, two start phases each (16 passes).
       Every pass must deliver every byte unerased, post ``LOCKED`` and
       meet the live lock rule, and the loop-freeze checker must stay
       quiet (``dv/tb/gen_freezeend.py``).
   * - ``retimed_own_frozen_peak``
     - The settings of ``retimed_own_frozen_preamble`` at the operating
       point that samples each transition at its peak, with the decision
       checks aligned to that point. Lane 3 is at +31 on beats 17, 19, ...,
       47, which the generator confirms with the head model, drawing the
       start phase again where a clipped sample would take the other rail.
       Eight draws each play a live pass at 0 ppm, which must deliver every
       byte, and four retimed passes at -300, +300, -300 and +300 ppm with
       start phases within 0.4 UI either way. Each retimed pass must
       deliver every byte with no erasure, post ``RETIMED`` and ``LOCKED``
       with the saturation kind and no loss of lock, and meet ``XRPLLOCK``
       from ``TR_SWITCH`` on (``dv/tb/gen_peakfreeze.py``).
   * - ``retimed_late_pairs_free``
     - As ``retimed_own_frozen_peak``, with lane 3 at +31 on beats 17 to
       35 only. The fault model must show saturation on beats 17 to 36
       alone, every pair up to 37 frozen and pairs 38 to 47 free, and the
       loop-freeze checker must stay quiet in the live passes, whose
       freeze ends on beat 36.
   * - ``live_freeze_end_peak``
     - Live passes at 0 ppm on the peak-sampled point with ``TR_CTRL`` 3
       and ``TR_SWITCH`` 384, lane 3 clipped on odd beats from 17 to a last
       beat of 35 to 45, so that saturation freezes timing from beat 17 to
       beat 36, 38, ..., 46 (eight draws of six passes). Every pass must
       deliver every byte unerased, post ``LOCKED`` and meet the live lock
       rule, and the loop-freeze checker must stay quiet. A tentative
       decision at a clipped sample can be wrong at this operating point,
       so the lock rule is judged from the beat after the last saturated
       beat (symbol 296 to 376).

``crb_tr_sva`` rebuilds the error average and the arming of the loss-of-lock
threshold rule from the specification, with an armed rule kept through a
timing freeze and disarmed by the tracking error of an asperity beat, and
``a_lol_threshold`` asserts that every tracking error that leaves the
average above ``FLT_LOL[15:0]`` in an armed sector raises ``tr_lol`` in the
next clock. A copy of the lock detector that disarms the rule on a freeze
fails it in ``slip_after_coast``. The checker also forms the swing and level
sums of the swing rule itself from the tentative detector's equalized and
ideal samples and fault flags, and models the averages, the held level,
the arming and the count *C*. *C* goes up by one at each judged error with
16 *S* > 7 *L* and down by one at each other judged error, between 0 and
16, and a coast or an error that is not judged sets it to 0. The error of
an asperity beat is not judged but leaves the rule armed. No declaration
is made in the 50 used tracking errors that follow the last such error
of the sector, or 96 when the baseline loop of the pass (``FE_BLW``, or
``ALT_FE_BLW`` in a replay pass) is off, and *C* moves inside that window
as elsewhere. ``a_lol_swing`` asserts that a judged error outside the
window that leaves *C* at 16 raises ``tr_lol`` in the next clock.
``a_lol_limit`` asserts the acquisition limit at beat ``FLT_LOL[31:16]``
in a sector with no asperity beat up to that beat, and otherwise
``FLT_LOL[31:16]`` beats after the last asperity beat, and ``a_lol_cause``
that ``tr_lol`` rises only by one of these three rules. The cover points
``c_lol_swing_tail`` (a count at 16 inside the window declares as the
window closes), ``c_lol_swing_dip`` (a swing that dips below the
threshold still declares) and ``c_lol_limit_held`` (an asperity before
beat ``FLT_LOL[31:16]`` holds the limit back) mark the cases of the
window, the falling count and the held limit.

``a_zps_loop_off_no_load`` in ``crb_tr_sva`` asserts that with the loop off
and ``ZPS_EN`` set the accumulator only adds ``TR_FREQ`` and the move
through a live sector start. The replay checker bound to ``crb_frc`` models
the rule of ``BUF_STATUS.LOCK_LOST`` (``a_capture_lock_lost``), requires a
RELEASE accepted in the clock a capture completes to leave the sector Held
(``a_release_at_take``), and checks that the one-beat close of a pass
pre-empted before its first beat carries zero codes and raises no fault
(``a_blank_codes``, ``a_blank_no_fault``).

Two more bound checkers follow the buffer and the loops. ``crb_frc_span_sva`` checks that
the held sector's span record arrives by its status and equals its own
capture's record, and that a capture waits only on an undecided held sector.

``crb_loop_freeze_sva`` traces every loop update to its beat through the
stream sideband. It counts sectors from reset and beats from each start of
sector on ``frc_sb`` (front-end input), ``sfe_sb`` (front-end output) and
``fdts_sb`` (tentative detector output, where the loop errors leave), and
checks that the sideband of every beat on ``frc_sb`` is on ``sfe_sb`` 2
clocks later and on ``fdts_sb`` 12 clocks later, apart from the fault flag
that joins it at the equalizer input. The specification names no internal
stage, so the 2 clocks come from its asperity-mode rule (beat *n* + 3
enters the front end in the clock after beat *n* leaves it), and the 10 clocks
after the front-end output from the tracking error, formed 13 clocks after the
front-end output and three after the tentative detector. ``CRB_SFE_LATENCY``
and ``CRB_LMS_ERR_DELAY`` agree. It builds the freeze of every beat at the
front-end output from the detector flags, the masks, the replay span freeze and
the holdoff, and keeps it by sector and beat number. In each clock it takes the
beat whose error is due from a short line behind the error stage, looks up the
freeze of that beat and of its two neighbours by number, and decides from the
active registers whether the loop is offered the beat. The update clocks are
the specification's:

.. list-table::
   :header-rows: 1
   :widths: 18 34 48

   * - Loop
     - Beat whose error is due
     - Offered when
   * - Gain
     - on ``fdts_sb`` 2 clocks before (update at *t* + 14 for a beat
       entering the front end in *t*)
     - ``FE_AGC`` [8] (``ALT_FE_AGC`` on a replay pass), first symbol at or
       above ``ADAPT_START``, its sector the last to enter the front end and
       no sector starting there in that clock
   * - Baseline
     - as gain
     - as gain with ``FE_BLW``, and the thermal-asperity mode off
   * - LMS
     - on ``fdts_sb`` 1 clock before (*u* + 11 for a beat entering the
       equalizer in *u*)
     - ``EQ_LMS`` [4] (``ALT_EQ_LMS``), ``ADAPT_START``, its sector the last
       to enter the equalizer
   * - Timing, acquisition
     - at the front-end output 4 clocks before
     - live sector, ``LOOP_EN``, beat at the front-end output in clock
       *S* + 7 or later with its first symbol below ``TR_SWITCH``, its sector
       still at the front-end output
   * - Timing, tracking
     - on ``fdts_sb`` 3 clocks before (formed at *t* + 13)
     - live sector, ``LOOP_EN``, first symbol at or above ``TR_SWITCH``, the
       clock *S* + 21 or later, its sector still at the front-end output

*S* is the clock of ``tr_slew_done``. The specification puts an
acquisition error in the phase accumulator at *t* + 6 and says that *P*
takes effect in the clock after the error is formed, so the error is formed
at *t* + 4, as its Coasting paragraph also states. The checker uses four.
With four, the first acquisition error of every sector in the
tests we ran comes from the beat at *S* + 7, as the schedule requires. With
six it would come from the beat at *S* + 5, sampled before the last step of
the zero-phase-start move.

For each loop the checker asserts that

- no update comes from a beat on which the loop is frozen, and the state
  then holds (the timing loop has no proportional or integral term in the
  next clock),
- the beat just before the first frozen beat of a freeze updates the loop
  when the loop is offered it (``a_<loop>_before_fault``),
- the first beat after the holdoff updates it when offered
  (``a_<loop>_after_holdoff``),
- every offered beat that is not frozen updates it, and no update comes
  without an offered beat.

The update strobes are the loops' own (``sfe_agc_upd_s2``,
``sfe_blw_upd_s2``, ``eq_apply`` and ``tr_err_sample``), but the checker
decides which beat each one belongs to and whether it is due, so a freeze
or a schedule that is off by a beat fails. The cover points
``c_<loop>_before_fault`` and ``c_<loop>_after_holdoff`` (gain, blw, lms,
timing) are hit by ``loop_freeze_edges``: with every loop closed and
named by the saturation mask, a 6x overdrive on beats 200 to 215 is flagged
on beats 200 to 216, after ``ADAPT_START`` and ``TR_SWITCH``, once with the
reset holdoff of 8 and once with 0. The replica must flag exactly those
beats, and the status must report the saturation alone.

Some cases are left out. In a replay pass the timing loop is checked for
the freeze alone, because the sideband does not say whether the pass is
held or retimed. Baseline updates in the thermal-asperity mode are not
judged, because the mode overrides the loop and its freeze, and neither is
a gain or baseline strobe in the clock a sector starts at the front-end
input, where the restart overrides the update.

``loop_freeze_acquisition`` places the same overdrive on preamble beats 26
to 29 (flagged on 26 to 30, holdoff 4), where timing acquisition uses the
beats and no other loop adapts yet. The timing loop must drop the
acquisition errors of the frozen beats and take those of beats 35 and 36,
the first two after the holdoff, so a freeze that acts at the wrong clock
after the front end fails it. A second sector runs the same overdrive with a
holdoff of 3.

We applied three deliberate test bugs by hand to copies of the tree, never
to the product, and ran ``loop_freeze_edges`` on each. Every one failed in
this checker. Run again with ``+verilator+error+limit+100000``, each
listed every failing assertion, each failing once per sector:

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Planted bug (copy only)
     - Failing assertions
   * - Gain and baseline freeze one beat early (``crb_sfe`` freeze line one
       clock shorter)
     - ``a_gain_before_fault`` first, then ``frozen_beat``,
       ``frozen_holds`` and ``released`` of both loops and
       ``a_blw_before_fault``. ``crb_sfe_sva`` fails too.
   * - LMS freeze one beat late (``crb_eq_lms`` freeze line one clock
       longer)
     - ``a_lms_frozen_beat`` first, then ``a_lms_after_holdoff``,
       ``a_lms_frozen_holds`` and ``a_lms_released``. ``crb_eq_sva`` fails
       too.
   * - Tracking freeze one beat early (``crb_tr`` tracking freeze line one
       clock shorter)
     - ``a_timing_released`` first, then ``a_timing_before_fault``,
       ``a_timing_frozen_error`` and ``a_timing_coasts``. No other checker
       fails.

Capture tail tests
------------------

These tests are written by ``dv/tb/gen_tail.py`` into the top-level suite
(``dv/tb/tail.mk``). Their expected values come from the written data and
the model, apart from ``XHELD``, which compares a held pass with the block's
own live pass.

The retimed cases drive the written track themselves. The codes come from
the head model's replica at a held word (the same doubles and noise
sequence), and the read gate falls at the sector's last beat while the
track (pad, then the 2T pattern) goes on for 40 more beats. The live loop
and zero-phase start are off with the word at 0, so the capture drifts
against the symbols by the disk offset alone, and the live pass looks for
the inverted mark and delivers nothing. The replay then runs retimed with
the loop on. A forward slip larger than the 24-symbol pad leaves the last
data symbols after the read gate, in the tail only. The codes do not pass
through the head model's closed loop or its track after the gate, so these
cases do not depend on that part of the testbench.

Where a pass is expected to end short, the generator takes its last beat
from the pass-length rule (first *m* with 8 *m* + *D* + 20 >= 8 (*N* +
*T*), *T* the tail beats that fit), the bits from the equalizer delay of 3
symbols, and *D* from the disk offset. It picks sector lengths that put *D*
at least 3 samples from a step of that rule, so the byte count is fixed and
only the lanes of the last byte may be erased.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Test
     - What it checks
   * - ``tail_held_exact``
     - ``CAPT_TAIL`` reads 12 after reset. Held replays of a noisy
       300-byte sector (10 dB, with bit errors) at tails of 12 and 31 equal
       the model's decoder stream (bits, erasures, first and last) and the
       live pass's front-end beats (``XHELD``), with no extra beat. A third
       round has the next sector at the minimum gap, locks the first while
       the second runs, and replays it exactly. A reset 8 clocks after a
       sector's gate falls, inside its tail of 31, leaves the buffer empty
       and ``CAPT_TAIL`` at 12, and the next round is exact again. Each
       noisy sector is drawn until the model's live pass has bit errors.
   * - ``tail_retimed_ppm``
     - 3,000 and 3,600-byte sectors with the 24-symbol pad at -1,000 ppm
       (forward slips of 24.6 and 29.4 samples) and +1,000 ppm, reset tail.
       Every retimed replay delivers every byte with no erasure and no
       ``SHORT``.
   * - ``tail_next_sector``
     - A 3,600-byte sector at -1,000 ppm, then a second one at the nominal
       rate and phase after 7 gate-low beats (the minimum gap), at tails of
       12 and 31. The second decodes live exactly with no late start, the
       first is locked while it runs, and its retimed replay delivers every
       byte. Then five rounds of two 300-byte sectors at the minimum gap
       with the first left unlocked, its pad set so that the second is
       captured from each slot 0 to 4 of a buffer word inside the first
       one's tail. Both decode live, and a held replay of the second
       (``XHELD``) and a retimed one deliver every byte.
   * - ``tail_zero``
     - ``CAPT_TAIL`` = 0. A held replay is exact (``XHELD``), a
       1,600-byte sector with the 112-symbol pad replays every byte at
       -1,000 ppm, and a 2,000-beat sector with the live pad (16 samples of
       slip) ends short: ``SHORT`` is set, and erasures are allowed only from
       lane 4 of the last byte, the only one the rule cuts.
   * - ``tail_buffer_end``
     - ``CAPT_TAIL`` = 31 with sectors that end near the 5,120-beat buffer.
       A 5,118-beat held replay is exact (``XHELD``) with no overflow. At
       -390.625 ppm (16 samples of slip) sectors of 5,100 and 5,118 beats,
       keeping 20 and 2 tail beats, replay every byte, and one of 5,120 beats,
       keeping none, ends short as ``tail_zero`` does. A sector captured from
       slot 4 of a short sector's tail fills the buffer at 5,116 beats (no
       overflow, held replay exact) and overflows at 5,117.

Every test ends with ``XLIVE``, so the live record of every pass must be
checked. The monitor checks only the sector's own beats, because the head
model records the beats it drives with the gate high, so the live phases
kept for tail beats are not verified by these tests.

Gate-level simulation
---------------------

We simulate the netlist of ``make synth`` (``1_2_yosys.v``, before
placement) in Icarus Verilog 13 with the flow's ASAP7 RVT cell models and
``empty.v``. No initial value is set, so every flop and RAM word starts
unknown. The RAM macro is simulated by the testbench model
``dv/gls/fakeram7_256x256.v``, which behaves like the bank in ``rtl/sim``.
We do not use the platform's model, because it ORs every write into the old
word. ``dv/gls/tb_gls.v`` plays a stimulus file that ``dv/gls/gen_gls.py``
writes, and expected values come from the model's reset table and the
written data. ``make gls-rtl-reset`` and ``make gls-rtl-sector`` run the
same files on the simulation list.

- ``gls-reset``: every input and ``rst_n`` are unknown for three clocks,
  then reset is asserted with the read gate high. Every output must be 0
  while reset is asserted. From the release on, ``dec_valid``,
  ``dec_first``, ``dec_last``, ``dec_replay``, ``dec_abort``,
  ``dec_erasure``, ``phase_word``, ``irq``, ``pready`` and ``pslverr`` must
  be known in every clock, and ``dec_nrz`` and ``dec_tag`` with
  ``dec_valid``. Three resets are each followed by a read in the first clock
  after the release (``ID``, ``SYNC_PATTERN``, ``SECTOR_BYTES``), then every
  register of the reset table is read.
- ``gls-sector``: a sector of ``GLS_BYTES`` (64) random bytes with a
  64-symbol preamble uses noiseless codes of the {1.0, 0.4, -0.1} channel at
  zero offset. It runs live, held and retimed, and a second sector runs live
  with the gain, baseline and LMS loops on. Every beat must carry the
  written byte with no erasure and the right flags and tag, and the status,
  counters, ``BUF_STATUS`` and ``irq`` are read after each pass.

A run passes only on its own PASS line and a zero exit. The testbench
prints the cycle, the decoder beats checked and the errors every
``GLS_PROGRESS`` clocks (100), and it ends a run with a FAIL at 200 errors.
Without that stop, a netlist that fails on every clock waits out each poll
and beat time-out of the stimulus, which takes about half an hour. The
clock budget in the stimulus cannot end a netlist that is stuck inside one
time step, so ``timeout`` bounds every run at ``GLS_TIMEOUT`` seconds of
wall time (1,800), and a time-out is a FAIL. A run whose progress lines stop
is stuck, and one whose lines keep coming is slow.

The results of both runs on the netlist of ``make synth``, with their run
times, are in the README (Gate-level simulation).

A planted unknown on ``dec_abort``, a wrong expected byte, a missing
netlist and a stimulus line with missing fields each made a run fail, on
copies, and ``GLS_TIMEOUT`` set to 2 s made ``make gls-rtl-sector`` fail
with its time-out line. The runs do not cover the live timing loop, fault
detection or erasures, because the stimulus is open-loop and noiseless.

Results
-------

The measured results, the synthesis, layout and gate-level figures and the
CI time are given once, in the README, each with the make target that
measured it and the RTL and SDC it ran on. These notes do not repeat them.

Sector turnover tests
---------------------

These tests cover what a sector leaves behind when the next one starts: loop
errors still in flight, a tail that is being written, and a frequency
estimate that a pre-emption cuts off. They are written by
``dv/tb/gen_turnover.py``.

Three testbench commands time them. ``RAT`` reads a register with its first
access cycle in a given clock of a sector, counted from the clock *c0* in
which the sector's first beat is at the front-end output. For a live sector
*c0* is taken from the port, three clocks after the gate is first sampled
high. A sector that starts late is not placed by its gate, so for it *c0* is
the clock in which ``sfe_sb`` shows its first beat. ``RAT`` can expect a
value or a change since the last timed read of the same register. ``WAT``
places the next APB transfer the same way, and ``WPS`` places the next beat
a given number of clocks after ``frc_pass_start``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Test
     - What it checks
   * - ``tr_restart_next``
     - Four pairs of live 60-byte sectors at the minimum gap, each with a
       40-symbol preamble, through {16, 6.4, -1.6} codes with 6 codes of
       noise, ``TR_CTRL`` = 1, ``TR_SWITCH`` = 0, ``TR_GAIN_TRK`` = 0x0A05,
       ``TR_FREQ`` = 0x123 and ``FLT_SAT`` = 0. In the second sector of a
       pair ``RB_FREQ`` must read ``TR_FREQ``, and ``RB_PHASE`` must grow by
       exactly ``TR_FREQ`` per clock, from *c0* + 1 (every other pair) or
       *c0* + 2 up to *c0* + 26. The sector's own first tracking error is
       formed no earlier than *c0* + 30.
   * - ``loop_owner_short``
     - 24 live sectors of 1 to 4 beats of random bits, each followed at the
       minimum gap by 24 beats, with ``FE_AGC`` and ``FE_BLW`` at 0x106,
       ``EQ_LMS`` = 0x16, ``EQ_ADAPT_MASK`` = 0x3F7 and ``ADAPT_START`` = 0.
       Three reads at *c0* + 4, + 7 and + 10 of the second sector take
       ``RB_GAIN`` (the reset ``FE_GAIN``), ``RB_BASELINE`` (0) and one
       ``RB_COEF`` of an adapted tap (the reset table), in a rotating order.
       The sector's own first updates reach them no earlier than *c0* + 14
       and *c0* + 12.
   * - ``loop_owner_preempt``
     - The same loops, also on in the alternate settings, on retimed passes
       of a 100-beat capture cut by a live gate 5 to 25 clocks after
       ``frc_pass_start``. The live sector starts late, and the same three
       reads are taken from its *c0*. Every status is counted.
   * - ``tail_discard_held``
     - ``CAPT_TAIL`` = 31, ``SECTOR_BYTES`` = 6, no auto-lock. From reset,
       sector A of 12 beats is captured from slot 0, and sector B of 1 to 3
       beats starts at the minimum gap inside A's tail, is captured and
       waits. A LOCK or REPLAY of A, written five clocks after B's last beat
       entered the front end, discards B. A and its whole tail take words 0
       to 8, so after A is released a capture of 5,110 beats from word 9
       reaches A's first word with its beat 5,075, and a LOCK of A that
       arrives with its beat 5,087 must be rejected with ``BUF_ERR.TAG``.
       Two cases of A alone bound that point: a LOCK with beat 5,063 is
       accepted and one with beat 5,087 is rejected.
   * - ``tail_discard_sweep``
     - Written by ``dv/tb/gen_tailsweep.py``. From reset, a 6-byte sector
       A (77 beats with a 512-symbol preamble, a track at 0 ppm) is
       captured from slot 0 with ``CAPT_TAIL`` = 31 or 20 and no
       auto-lock, and B of 1 to 3 beats follows at the minimum gap inside
       A's tail and waits. A LOCK or REPLAY of A, in turn, has its access
       phase in *c0* + 3 to *c0* + 43 of B, so B is discarded before,
       across and after the end of A's tail and of its own. B must post a
       sync miss, ``BUF_ERR`` must stay 0 and the buffer must stay Locked
       with A's tag. A's held or retimed pass (``ALT_TR_MODE`` 0 or 1) must
       deliver every byte with no erasure and post its status. After A is
       released, a capture from the next word that the rule under Captures
       and overflow gives must reach A's first word, which a LOCK of A
       shows, in turn accepted 3 beats before that reach or rejected with
       ``BUF_ERR.TAG`` 8 beats after it. The discard is taken to act on
       the beat of B that enters the front end in the clock after the
       access phase. Two cases of A alone per tail check both probes
       first. There are 492 discard cases. The specification does not
       place the reach among the five beats of a word, so a next word one
       off is caught on one side only (one word late by the early LOCK if
       the reach comes with the word's first beat, one word early by the
       late LOCK if it comes with the word's write), and one case checks
       one side. Two words off is always caught.
   * - ``drift_cut_late``
     - Eight retimed passes without a seed of 64-byte captures taken with
       the live loop off at -300 and +300 ppm (512-symbol preamble,
       ``TR_SWITCH`` 0x180, ``TR_CTRL`` = 3 for the pass), each cut by a live
       sector whose gate is first sampled 55 to 60 clocks after
       ``frc_pass_start``. The live sector and the rerun must deliver every
       written byte with no erasure, and the cut pass posts its abort
       status.

Limits of the tests
-------------------

These limits of the checks and of the assumptions behind them come on top of
those given with each test above.

- The coverage counters of a listed known failure are merged when it
  fails exactly its listed kinds, so logic that only such a test reaches
  counts as covered although the test misses one of its checks.

- The Python model has no loops, so the closed-loop tests check against the
  written data and the lock rule, not against a bit-true model. The
  closed-loop head model is checked only against a Python replica written
  from the same description (``head_model_codes``).
- A retimed pass is known to meet the lock rule only in the cases these
  tests run. Its sampling phase is rebuilt from the interpolator's rules and
  the head model's record, not measured on the replayed samples (see Replay
  and retry tests).
- The threshold of the swing rule of loss of lock (16 *S* > 7 *L*) and
  its windows of 50 and 96 tracking errors after an asperity were chosen
  from traces of the top-level tests on both operating points, the same
  tests that judge it. The rule declares every fractional step of the
  slip tests in time and no sector of the guard tests
  (``lol_clean_guard``, ``coast_no_false_lol`` and the asperity recovery
  tests, on both operating points) on their draws, which does not show
  that it holds on other channels, targets or noise levels.
  ``slip_asperity_tail`` and ``slip_asperity_tail_peak`` put steps in the
  tail of an asperity with the baseline loop on. Other draws fail:
  ``asperity_lock_spread`` has four sectors that post a false loss of
  lock after the tail, ``asperity_tail_step`` has two steps declared too
  late for the erasures to reach their wrong bits, and
  ``asperity_tail_step_blw_off`` has every step so declared with the
  baseline loop off (listed known failures).
- No test reads a loop state during a freeze other than through the
  readback registers. In ``fault_lock_lost`` the gain and baseline
  readbacks of its channel do not move even without the freeze, so only the
  LMS part of the loss-of-lock freeze is shown to be needed there.
- The live passes of ``retimed_lost_lock`` are flagged by saturation, whose
  live freeze mask (``FLT_MASK`` 0x1E1F1F1E) leaves timing running, so the
  flag never protects the live loop. A defect that the detectors flag with
  the live timing freeze on is kept out of the live loop and does not make
  this case. Only dropout and asperity spans move their first beat back,
  and the span lead is at most 15 beats.
- The span bound of the lost-lock cases assumes that only saturation raises
  spans (dropout and asperity detectors off, which the live status
  confirms) and maps captured positions to written symbols through the head
  model's phase record and its equalizer delay, with one symbol each way
  for rounding.
- The live record monitor does not check a pass whose codes fit several
  places of the head model's record with different steps (it counts it as
  ambiguous, which fails the test), the last word of a pass cut short, or
  the slew beat of a pass cut before it.
- The loop freeze checker leaves out the cases given at the end of its
  description, takes the timing schedule from ``tr_slew_done``, and checks
  the update strobes, not the size of each update.
- ``eq_delay_long`` runs on the loop channel with its own least-squares
  table, whose tap 3 is a side tap. Two of its sectors with every tap
  adapting also meet the bound, so the test shows that the bound holds,
  not that the reset adapt mask is needed on that channel. Of the start
  phases from -0.5 to +0.5 UI that the bound names, it plays three at each
  offset.
- ``regmap_settings`` checks the reset values, writable fields, strobes and
  commit of ``TR_GAIN_ACQ``, ``TR_GAIN_TRK``, ``TR_SWITCH``, ``VIT_MASK``,
  ``VIT_CTRL``, ``SYNC_WIN_START``, ``ERASE_GUARD`` and the alternate loop
  and guard registers, but of their effects only those of
  ``SYNC_WIN_START``, ``VIT_CTRL`` and ``VIT_MASK``. The loop tests run the
  timing gains and switch point at their reset values.
- The generated FDTS tables never use the two fraction bits of the base and
  feedback coefficients or the "must be 0" mapper code, so the unit
  testbench reaches those only through the model's ``--flip-planes``
  option and directed cases.
- The replay proof uses a 10-beat buffer with 3-bit beats, 2-bit live
  phases and its own RAM model, and ties off the fault unit's span and lock
  records. It checks data and order against the controller's own choice to
  take or discard a waiting capture, not the choice itself, which only
  simulation checks.
- The gate-level runs simulate the netlist of ``make synth`` before
  placement, with zero delays, an ideal clock and a testbench model of the
  RAM macro, on an open-loop, noiseless stimulus at zero phase and
  frequency offset.

Open test plan
--------------

These cases have no test yet, although their features are built:

- loops: a coefficient write in the clock a commit is applied (the
  register checker follows the reload rule in every test, but no test
  places a write in that clock);

- capture tail: the live phases recorded for tail beats (the testbench's
  live-record monitor skips them), clearing ``CAPTURE_EN`` during a tail, a
  replay command that arrives while a tail is written, the overflow of a
  capture that started inside a tail, and a waiting capture discarded in
  mid-tail;

- retimed pass without a seed: a pass pre-empted before its first pair,
  back-to-back passes without a seed, and a retimed pass with
  ``LOOP_EN`` = 0;

- replay: a fault detected in the last beats of a sector with the next one
  at the gap (the sync-miss form runs), and a write-one-to-clear of
  ``IRQ_STATUS`` in the clock the hardware sets the same bit.

Mutants
-------

The planted faults of ``make mutants`` are one-line changes to the RTL. They
are deliberate test bugs. ``dv/mutants/table.tsv`` keeps each one as file,
line, old text, new text, catching test, unit and class (control or
datapath). ``tools/mutants_run.sh`` applies each row to its own copy of the
repository and runs the catching test there, so the product RTL is never
changed.

``tools/mutants_draw.sh`` draws the lines with ``shuf`` from a named seed,
half in control logic and half in the datapath, round robin over the units
it is given, and picks each line's fault from a fixed list of operators. A
later draw only appends rows. Rows can also be chosen by hand on new logic,
in the same format under a comment line that says so. We do this where the
draw cannot reach, because its operators never touch index expressions and
it skips parameters, which is where an off-by-one in a delay line lives. A
row leaves the table only when its mutant does not build or its line is
gone. ``dv/mutants/units.txt`` lists the units whose rows run in CI. Every
unit is listed.

We classify a row as follows:

- killed: the catching test fails, by a check, a bound assertion or the
  testbench's cycle watchdog;
- survived: the test passes;
- equivalent (eqy): the test passes and the row's proof in
  ``dv/mutants/proofs`` passes on the mutant's copy against the unchanged
  source (a proof that fails or cannot run leaves the row a survivor);
- waived: a survivor listed in ``dv/mutants/waivers.tsv`` with its reason
  (at most two rows);
- no-build, line-gone, timeout: the model of the catching test does not
  build from the mutant (Verilator runs with ``-Wall``, so a warning stops
  the build), its text is no longer in the file, or the build or run hit
  the wall-clock limit of ``MUTANT_TIMEOUT`` (900 s). None of these is a
  kill.

``make mutants`` fails on any row that is not killed, equivalent or waived.
A row whose line has moved takes the line nearest its recorded number that
holds exactly its text. Each catching test first runs on the unchanged copy,
and its build folder seeds every mutant of that test, so only the Verilator
model is rebuilt per mutant. The model is built on its own
(``mutant-build-<test>`` in ``dv/tb/mutants.mk``) before the test runs, so
that a build failure is never taken for a kill. Mutant builds and their
baselines use the compiler flags of ``make test``, so the baselines take
their objects from the C++ cache that ``make test`` filled and a mutant
recompiles only the generated files its change touched. A row whose test is
``test-top`` runs ``mutant-test-top`` (``dv/tb/mutants.mk``), which runs the
same tests, judged by ``dv/tb/top_verdict.sh`` against the same known
failures, and stops at the first result that would fail ``test-top``. It runs them shortest first, by the times of the
baseline's ``test-top`` run. A row can instead name one top-level test
(``test-top-<name>``), which shares the baseline of the whole suite, and
that test must itself have passed in the baseline, or the row counts as a
failed baseline. A listed known failure catches a mutant in the whole suite
when the mutant changes its set of failed kinds or makes a checker fire.
``MUTANT_JOBS`` baselines, and then mutants, run at a time (by default
``JOBS``, the core count).
``$(BUILD)/mutants/results.tsv`` gives each row's build and run time in
seconds.

Rows by unit
~~~~~~~~~~~~

The table below splits the rows of ``dv/mutants/table.tsv`` by unit and by
their state in the full run of ``make mutants`` in the mutant row of the
README (Measured results).

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 10 16 10 10

   * - Unit
     - Rows
     - Control
     - Killed
     - Equivalent (eqy)
     - Waived
     - Survived
   * - ``crb_eq``
     - 6
     - 3
     - 6
     - 0
     - 0
     - 0
   * - ``crb_fdts``
     - 3
     - 1
     - 2
     - 0
     - 1
     - 0
   * - ``crb_frc``
     - 20
     - 14
     - 19
     - 1
     - 0
     - 0
   * - ``crb_rdc``
     - 3
     - 2
     - 3
     - 0
     - 0
     - 0
   * - ``crb_regs``
     - 4
     - 2
     - 4
     - 0
     - 0
     - 0
   * - ``crb_sfe``
     - 8
     - 6
     - 8
     - 0
     - 0
     - 0
   * - ``crb_sync``
     - 4
     - 2
     - 4
     - 0
     - 0
     - 0
   * - ``crb_vit``
     - 4
     - 2
     - 4
     - 0
     - 0
     - 0
   * - ``crb_itp``
     - 4
     - 2
     - 3
     - 1
     - 0
     - 0
   * - ``crb_tr``
     - 21
     - 15
     - 21
     - 0
     - 0
     - 0
   * - Total
     - 77
     - 49
     - 74
     - 2
     - 1
     - 0

The rows that are not killed:

- M004 (``crb_fdts``, reset value of the last-decision register) is waived
  as equivalent. Every sector begins with a start-of-sector beat, which
  seeds the selection chain, so the reset value never reaches a decision.
- M033 (``crb_itp``, ``>`` to ``>=`` in a minimum) and M037
  (``crb_frc_fault_span``, ``>`` to ``>=`` in a subtraction clamped at 0)
  give the same value when the two operands are equal. ``eqy`` proves each
  equivalent to the unchanged unit (``sat`` strategy, depth 5) in every run.

Some rows are caught only by a particular test or checker:

- M035 (``crb_frc_buf``, ``&&`` to ``||`` in the slew-beat capture) makes a
  difference only for a capture that waits for the held sector's status,
  which ``random_spans`` plays.
- M040 (``crb_tr``, ``&`` to ``|`` in the retimed flag taken at the start of
  a sector) runs the retimed schedule inside ``crb_tr`` for a held replay
  pass while the replayed data stay bit-exact. ``held_acquisition_limit``
  catches it: with the lock threshold at its top value the lock comes with
  the eighth used error, and by the held schedule neither pass may miss the
  acquisition limit at beat 38, while the retimed schedule acquires from
  beat 31 at the earliest and declares loss of lock.
- M014 (first flop of the reset synchronizer reset to 1) leaves reset one
  clock early. The bound checker ``crb_reset_sva`` asserts that reset is
  asserted at once and released at the second rising edge after ``rst_n``
  rises, as the clock and reset section of the interface specification
  gives, and catches it. ``crb_held_pass_sva`` asserts that
  ``tr_itp_phase`` is 0 on every beat of a held pass.

A row leaves the table only when its mutant does not build or its line is
gone, so the ids have gaps (M001, M006, M017, M023 to M026, M041, M044,
M071, M074, M075, M078 to M080, M086, M087 and M089). M071 halved the
pair distance of the frequency estimate, which no longer builds under the
lint flags of the top-level model because the estimate's pair counts are
sized from that distance. Rows M035 to M042 (seed
``crb-mutants-2``, ``crb_tr`` and ``crb_frc``) and M043 to M046 (seed
``crb-mutants-3``, ``crb_eq`` and ``crb_sfe``) were drawn and committed
before their first run.

Rows chosen by hand
~~~~~~~~~~~~~~~~~~~

Rows M047 to M069 are chosen by hand on the per-stage freeze delay lines of
the front end, the LMS loop and timing recovery, the ``ADAPT_START`` compare
in ``crb_sfe`` and ``crb_eq_lms``, the capture wait and release in
``crb_frc_buf``, the span merge distance in ``crb_frc_fault_span`` and the
capture tail in ``crb_frc_buf`` and ``crb_frc_buf_tail``. Seventeen of them
are in control logic by the draw's rule. Rows M070, M072, M073, M076, M077,
M084, M085 and M090 are on the frequency estimate of a retimed pass without
a seed (``crb_tr_drift.v`` and ``crb_tr.v``), M081 on the live accumulator
load with the loop off and zero-phase start on, M082 and M083 on the
capture's own loss of lock and a RELEASE in the clock a capture completes,
and M088 on the asperity disarm of the loss-of-lock rules (review rows 59,
62, 63 and 71). M090 and M091 replace M086 and M089, whose lines were
rewritten, with the same faults on the new lines. The swing rule of loss of
lock has M091 on its window after an asperity, M092 on its count, which
falls by one at a low judged error, and M093 on the window's length with
the baseline loop off. M094 is on the acquisition limit held back by an
asperity and M095 on the set-point force of the frequency estimate (review
rows 78 to 82). Rows M090 to M095 are classed as control, because each
changes a flag or a count that decides when the lock detector or the
estimate acts.

Each row names the top-level test that catches it (``test-top-<name>``) or
the whole suite (``test-top``). The Line column gives the line that holds
the row's text in the current RTL. ``dv/mutants/table.tsv`` keeps the line
each row was written with, and the runner takes the nearest line that holds
exactly its text. The Failing check column gives the check that failed when
the row was last run alone (``tools/mutants_run.sh`` with
``MUTANT_ROWS``), where that run recorded it. Whether every row is killed
in the current tree is the result of ``make mutants`` in the README.

.. list-table::
   :header-rows: 1
   :widths: 8 22 34 18 18

   * - Row
     - Line
     - Fault
     - Test
     - Failing check
   * - M047
     - ``crb_eq_lms.v`` 32
     - LMS freeze delay one clock long
     - ``freeze_alignment``
     - ``a_lms_frozen_beat``
   * - M048
     - ``crb_eq_lms.v`` 34
     - error beat counted as 4 symbols, not 8
     - ``adapt_start``
     - ``a_lms_released``
   * - M049
     - ``crb_eq_lms.v`` 110
     - ``>=`` to ``>`` in the adaptation start
     - ``adapt_start``
     - ``a_lms_released``
   * - M050
     - ``crb_eq_lms.v`` 131
     - LMS freeze line fed from the gain freeze bit
     - ``freeze_alignment``
     - ``a_lms_frozen_beat``
   * - M051
     - ``crb_frc_buf.v`` 288
     - ``&&`` to ``||``, the capture takes beats after its last one
     - ``spans_short_next``
     - ``a_locked_not_written``
   * - M052
     - ``crb_frc_buf.v`` 302
     - a capture waits only in the clock of the status, so never
     - ``spans_short_next``
     - ``a_held_tail_done_before_next``
   * - M053
     - ``crb_frc_buf.v`` 306
     - beat count of a released capture one short
     - ``spans_short_next``
     - ``a_sector_beats``
   * - M054
     - ``crb_frc_buf.v`` 315
     - ``==`` to ``!=`` on the tag of a waiting capture's span record
     - ``spans_wait_own``
     - ``a_held_spans_own``
   * - M055
     - ``crb_frc_buf.v`` 594
     - lock state of a released and of an ending capture swapped
     - ``capture_lock_state``
     - ``BUF_STATUS`` reads
   * - M056
     - ``crb_sfe.v`` 225
     - ``>=`` to ``>`` in the adaptation start
     - ``adapt_start``
     - ``a_gain_released``
   * - M057
     - ``crb_sfe.v`` 231
     - error beat count wraps at beat 512 instead of holding
     - ``loop_freeze``
     - ``a_gain_released``
   * - M058
     - ``crb_sfe.v`` 241
     - gain and baseline freeze bits swapped
     - ``freeze_alignment``
     - ``a_gain_released``
   * - M059
     - ``crb_sfe.v`` 55
     - front-end freeze delay one clock short
     - ``freeze_alignment``
     - ``a_gain_before_fault``
   * - M060
     - ``crb_tr.v`` 58
     - acquisition freeze delay one clock long (3 to 4)
     - ``loop_freeze_acquisition``
     - ``a_timing_frozen_error`` (holdoff-4 sector)
   * - M061
     - ``crb_tr.v`` 59
     - tracking freeze delay one clock short
     - ``freeze_alignment``
     - ``a_timing_released``
   * - M062
     - ``crb_tr.v`` 467
     - acquisition and tracking freeze taps swapped
     - ``freeze_alignment``
     - ``a_timing_released``
   * - M063
     - ``crb_frc_fault_span.v`` 114
     - ``<=`` to ``<`` in the reach of a dropout run
     - ``spans_merge_edge``
     - ``BUF_STATUS`` read and replay flags
   * - M064
     - ``crb_frc_fault_span.v`` 121
     - ``&`` to ``|`` in the shared-kind rule
     - ``spans_merge_kinds``
     - ``BUF_STATUS`` read and replay flags
   * - M065
     - ``crb_frc_fault_span.v`` 123
     - ``!=`` to ``==`` on the span count in the merge
     - ``spans_asperity``
     - ``BUF_STATUS`` reads and replay flags
   * - M066
     - ``crb_frc_fault_span.v`` 129
     - merge reach one beat long
     - ``spans_merge_edge``
     - ``BUF_STATUS`` read and replay flags
   * - M067
     - ``crb_frc_buf.v`` 325
     - room left for the tail one beat long
     - ``tail_buffer_end``
     - ``a_stream_beat``
   * - M068
     - ``crb_frc_buf_tail.v`` 66
     - tail count runs up instead of down
     - ``tail_buffer_end``
     - ``a_stream_beat``
   * - M069
     - ``crb_frc_buf_tail.v`` 101
     - ``==`` to ``!=`` where the tail closes the packer's word
     - ``tail_retimed_ppm``
     - ``a_raw_data``
   * - M070
     - ``crb_tr_drift.v`` 212
     - drift not negated, so *F* takes the sign of the drift
     - ``retimed_slip_short_pad``
     - ``a_drift_freq``
   * - M072
     - ``crb_tr.v`` 424
     - schedule starts from the first move, not the second
     - ``test-top``
     - not recorded
   * - M073
     - ``crb_tr_drift.v`` 232
     - phase lead of the second move with the wrong sign
     - ``test-top``
     - ``a_drift_lead`` (first in ``loop_owner_preempt``)
   * - M076
     - ``crb_tr.v`` 236
     - fit to ``TR_SWITCH`` inverted
     - ``test-top``
     - not recorded
   * - M077
     - ``crb_tr.v`` 303
     - a pass with ``ZPS_EN`` set taken for one that makes no move
     - ``test-top``
     - not recorded
   * - M081
     - ``crb_tr.v`` 650
     - accumulator loaded with ``TR_PHASE`` when ``ZPS_EN`` is set
     - ``live_zps_loop_off``
     - ``a_zps_loop_off_no_load``
   * - M082
     - ``crb_frc_buf.v`` 506
     - capture takes ``tr_lol`` before its own first beat
     - ``buf_lol_carry``
     - ``a_capture_lock_lost``
   * - M083
     - ``crb_frc_buf.v`` 583
     - RELEASE in the clock a capture completes ignored
     - ``release_at_capture_end``
     - ``a_release_at_take``
   * - M084
     - ``crb_tr_drift.v`` 208
     - partner's phase added to the drift instead of taken off
     - ``retimed_noseed_zps_off``
     - status check of the test
   * - M085
     - ``crb_tr_drift.v`` 240
     - lead taken off the second move's aim instead of added
     - ``retimed_noseed_zps_off``
     - preamble decisions of the lock rule
   * - M088
     - ``crb_tr.v`` 715
     - asperity disarm of the lock detector tied off
     - ``asperity_lol_recovery``
     - not recorded
   * - M090
     - ``crb_tr_drift.v`` 186
     - 8-beat estimate allowed only while a 16-beat one can still land
     - ``retimed_noseed_zps_off``
     - ``a_drift_second_move``
   * - M091
     - ``crb_tr_lock.v`` 188
     - swing window after an asperity never closes
     - ``slip_asperity_tail``
     - ``a_lol_swing``
   * - M092
     - ``crb_tr_lock.v`` 191
     - swing count restarts from 0 at a low judged error
     - ``slip_half_ui_peak``
     - ``a_lol_swing``
   * - M093
     - ``crb_tr_lock.v`` 187
     - swing window 50 errors long with the baseline loop off too
     - ``asperity_lol_recovery_blw_off``
     - ``a_lol_cause``
   * - M094
     - ``crb_tr.v`` 705
     - limit at beat ``FLT_LOL[31:16]`` not held back by an earlier asperity
     - ``asperity_spread_retimed``
     - ``a_lol_cause``
   * - M095
     - ``crb_tr_drift.v`` 106
     - no pair taken as free at the set point
     - ``test-top``
     - ``a_drift_first_move`` (first in ``retimed_own_frozen_preamble``)

A row that names ``test-top`` runs the whole suite and stops at its first
failure in the order of the baseline's run times, so the test that stops
it is the first to fail, not the only one. M073, M076 and M077 name the
whole suite because the test they were written against,
``retimed_noseed_next``, is a listed known failure, and a row's own test
must pass in the baseline. M095 names it too, because
``retimed_own_frozen_preamble``, which it was written against, is a listed
known failure. M072 names it because ``retimed_slip_short_pad`` estimates
over 8 beats and does not reach the schedule that M072 changes. M094 names
``asperity_spread_retimed`` rather than ``asperity_spread_recovery``,
because the second is a listed known failure.

The estimate checkers in ``crb_tr_sva`` and ``crb_tr_drift_sva`` are
written from the specification's rules. ``a_drift_starts`` asserts that a
pass without a seed whose pairs fit below ``TR_SWITCH`` estimates,
``a_drift_schedule`` keeps its own pair history and asserts when the
estimate runs, ``a_drift_first_move`` and ``a_drift_second_move`` assert
the two moves, ``a_retimed_first_move`` asserts that with ``ZPS_EN`` set
the first pair moves the replay phase at once, ``a_drift_quit_still``
asserts that an estimate that ends without a value makes no move,
``a_drift_freeze_drops`` asserts that a frozen pair never moves the phase,
``a_estimate_freeze`` rebuilds the estimate's freeze from the detectors,
masks and holdoff with the span left out and asserts ``frc_estimate_freeze``
against it, ``a_estimate_within_freeze`` asserts that it never freezes a
beat that ``frc_freeze`` leaves free, ``a_pair_free`` asserts the free flag
of each pair from it, and ``c_pair_span_only`` covers a free pair inside a
span. The estimate checker is bound at ``crb_rdc`` so that it sees the
fault unit and timing recovery together,
and ``a_drift_freq`` and ``a_drift_lead`` recompute *F* and the lead.
``a_drift_no_window`` asserts that the detector windows stay shut while
the estimate is pending, which matters because the pair stream holds the
CORDIC, so a schedule started from the first move would use no error before
the second move restarted it. ``a_drift_limits`` in ``crb_tr_drift_sva``
asserts that the last pairs, which the unit keeps in registers from the
sector start, stay those of the active ``TR_SWITCH`` while the estimate is
pending.

Five tests in ``dv/tb/gen_mutants.py`` (``dv/tb/mutants.mk``) make the cases
that these rows need:

- ``spans_wait_own`` for M054: a waiting capture whose own span record
  arrives while it waits. A and B each have a dropout that does not
  auto-lock, B (40 beats) follows at the minimum gap, and B must be held
  with one span and replay from it.
- ``capture_lock_state`` for M055: sectors alternate between the timing
  loop open and closed, and each capture must be held with its own
  lock-lost bit in ``BUF_STATUS``.
- ``spans_merge_kinds`` for M064: at the reset merge distance, a dropout
  followed 12 beats later by a saturation run records two spans, and by a
  second dropout one.
- ``spans_merge_edge`` for M063 and M066: the span tests keep their cases
  far enough from the edge of the merge distance that moving the reach by
  one beat (``random_spans``) or four (``spans_asperity``) either way gives
  the same spans. With no merge the model gives the gap *G* from the first
  dropout span's last beat to the second run's first beat (15 beats), and
  the same sector then records one span at ``FLT_SPAN_MERGE`` *G* and two
  at *G* - 1. Those two rows are not run against the other tests.
- ``held_lock`` plays two clean sectors at -0.5 and +0.25 UI and 200 ppm
  with the timing loop closed and replays each held. The live and the held
  pass must both deliver the written data and report
  ``SECT_STATUS.LOCKED``, and the held pass must not be marked retimed.

M060 is caught in ``loop_freeze_acquisition``, whose saturation flags
preamble beats 26 to 30 while timing acquires, and the freeze checker
compares every acquisition error with its own beat's freeze. M069 names
``tail_retimed_ppm``, because a held pass reads no tail beat.
