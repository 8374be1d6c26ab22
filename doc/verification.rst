Verification notes
==================

The block has one transaction-level reference model in ``dv/model``, written
from the interface specification. Expected values in every test come from
that model, from the brute-force FDTS, from the floating-point Viterbi or
from the written data, never from the RTL. Only the tentative detector and the
Viterbi detector have testbenches of their own. Everything else is checked at
the ports of ``crb_rdc``.

Every simulation runs in Verilator with assertions on, random initial state
(``+verilator+rand+reset+2``), fixed seeds and a cycle watchdog. The bound
checkers in ``dv/sva`` watch every unit boundary (contiguous valid from start
to end of sector, start and end pairing, sideband delay equal to the unit's
latency), the APB4 protocol on both sides, the decoder stream and the
phase-word step.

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
       clipping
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
     - bit-true replay interpolator: slips from the beat phases, the 8-tap
       interpolation from the coefficient include, full-scale flags, span
       flags, pass length, output clocks and aborts
   * - ``itp_vectors.py``
     - vectors of ``crb_itp`` for its unit testbench from that model: every
       table row and phase value, slips both ways (+-1,000 ppm, +2,100 ppm
       over 5,120 beats, -8,000 ppm, +12,000 ppm), held passes with random
       phase inputs, spans with lead, aborts and the end-of-pass rule. The
       writer fails if a row or a slip direction is missing.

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
       extremes, noisy data, reset in mid-sector
   * - ``test-vit-ber``
     - Viterbi BER target against the floating-point Viterbi
   * - ``test-top``
     - the whole block at its ports, tests listed below
   * - ``formal-fdts``
     - proof of the FDTS lane against nearest-neighbor search
   * - ``test-itp-model``
     - the interpolator model against the coefficient table (DC gain, unit
       impulse at phase 0), held passes equal to four times the codes, the
       slip rule, and a slow sine at every row against its exact value

The top-level tests are ``random_sectors``, ``back_to_back``,
``late_start``, ``sync_tolerance``, ``sync_miss``, ``short_sector``,
``full_scale``, ``table_write_gate_high``, ``commit_with_gate_rise``,
``reset_mid_sector``, ``apb_first_cycle``, ``pslverr``, ``fdts_clean``,
``tags``, ``fir_taps`` and ``fe_gain_offset``. The last two run some sectors
at an SNR where the model predicts wrong decisions, because noiseless
decisions hide an arithmetic error of a few LSBs in the front end or the
equalizer. Each compares every decoder beat with the model and reads the
sector status, counters and interrupt status over APB. ``stale_tag`` and
``saturation_fault`` cover features that are not built yet and are known
failures.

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
       the interrupt, Invalid, no pass, the live sector delivered; then
       overflow with no command and a capture that fits
   * - ``replay_gap``
     - a live sector entering the front end exactly 8 clocks after a
       replay's last beat (not late), and one whose gate rises 5 clocks
       inside the gap (late start, 5 beats dropped, correct data)
   * - ``replay_preempt``
     - a live gate during a replay after its first decoder beat: the pass
       ends with ``dec_last`` and ``dec_abort``, ``SECT_STATUS.ABORT``, the
       request stays pending, the live sector runs late, the rerun delivers
       the whole sector once, two passes enter the front end
   * - ``replay_preempt_pad``
     - a live gate after the replay's last decoder beat, during its pad:
       no abort, nothing pending, no second pass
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
       for beat, and the same decoder beats as its live pass
   * - ``replay_tag_skip``
     - 260 live sectors with tag 1 locked: the tag counter skips 1, and a
       REPLAY of tag 1 replays the locked sector
   * - ``regmap_timing``
     - reset values, writable bits and byte strobes of ``TR_LOCK``,
       ``ALT_TR_MODE``, ``ALT_TR_GAIN_ACQ``, ``ALT_TR_GAIN_TRK`` and
       ``ALT_SPAN``, their commit, and the new status bits clear at reset

These tests set ``ALT_TR_MODE`` to held, because the loops stay disabled in
them. The clock checks have limits that follow from watching the ports and
the front-end stream:

- ``replay_commit_drained`` and ``replay_auto_retry`` compare the clock in
  which ``COMMIT_PENDING`` falls with the first clock of ``REPLAYING``, so a
  pass that started in the commit clock itself and showed ``REPLAYING`` one
  clock later would not be caught.
- In ``replay_preempt`` and ``replay_preempt_pad`` the number of dropped
  preamble beats of the live sector is not predicted, so its sync position
  is not compared. Its data and late-start status are.

Open test plan
--------------

These tests belong to features that are not built yet:

- replay: a fault detected in the last beats of a sector with the next one
  at the gap (the sync-miss form runs), ``BUF_CMD`` in the clock a capture
  ends;
- faults: saturation, thermal asperity (including during the sync mark, with
  auto-retry), dropout and loss of lock, freeze and release, erasures;
- loops: lock from +-0.5 UI at +-200 ppm, LMS convergence, gain from +-6 dB,
  baseline wander, recovery within 64 symbols after a thermal asperity.

Mutants
-------

``dv/mutants/table.tsv`` holds the one-line faults. They are deliberate test
bugs, applied by ``tools/mutants_run.sh`` to copies of the repository, never
to the product. ``dv/mutants/units.txt`` lists the units whose share runs in
``make mutants``, and ``dv/mutants/waivers.tsv`` gives the reason for each
waived survivor (at most two). The shares of ``crb_sfe``, ``crb_eq``,
``crb_tr``, ``crb_frc`` and the RAM wrapper join when their loops, fault
detectors and replay buffer are built, because some of their mutants only
differ once those exist.
