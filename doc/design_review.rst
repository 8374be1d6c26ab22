Design review
=============

The plan was reviewed before design work by reviewers who had only the
requirements and the plan, and a second set of cases was raised later against
the same plan. Each finding below gives the failing case, its severity, the
fix now in the specification (or the reason for none) and the test or run
that covers it. A covering entry marked *planned* names a case that has no
test yet. It is listed in the open test plan of the verification notes until
it runs.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A faulty sector auto-locks and its replay goes pending. Idle was
       defined as no sector in flight and no replay pending, and a replay
       could start only at idle, so it never started, every later REPLAY was
       rejected and ``COMMIT_PENDING`` stuck at 1.
     - High (hang)
     - Drained means no sector in flight. A commit applies when drained with
       no replay running. A pending replay starts when drained, with the
       read gate low, no commit pending and the gap met.
     - ``make test-top`` (``replay_auto_retry``: a sync-miss sector
       auto-retried with a commit pending, commit first, then the pass with
       the new settings).
   * - 2
     - Sector A fails at the decoder and B starts 8 clocks later and
       overwrites the held capture. A later REPLAY replays B twice and A is
       never retried, with no error.
     - High (duplication, lost retry)
     - Every live sector has an 8-bit tag. LOCK and REPLAY carry a tag and
       are rejected unless it matches the held or capturing sector.
     - Tags on every decoder beat: ``make test-top`` (``tags``). Stale-tag
       LOCK and REPLAY rejected after A and B at the gap, LOCK during capture
       holds that sector: ``make test-top`` (``replay_stale_tag``,
       ``replay_lock_capture``).
   * - 3
     - Auto-retry locks A with a replay pending, firmware writes RELEASE, B
       is captured over A and the pending replay runs B under B's tag.
     - High (loss and duplication)
     - RELEASE is rejected while a replay is pending or running. CANCEL
       withdraws a pending replay.
     - ``make test-top`` (``replay_busy_release``). ``make formal-replay``
       (no pass without a request, depth 30).
   * - 4
     - A 5,120-byte sector with its preamble and mark needs more than 5,156
       beats against 5,120. A REPLAY or LOCK accepted during that capture was
       left pending on an Invalid buffer (hang) or replayed truncated data.
     - High
     - Sector length limited to 4,864 bytes. On overflow an accepted LOCK or
       REPLAY is cancelled, the buffer is unlocked and Invalid, and an error
       bit and interrupt report it.
     - ``make test-top`` (``replay_overflow``: read gate held past 5,120
       beats with a REPLAY and a LOCK accepted during the capture).
       ``make formal-replay`` (overflow of a ten-beat buffer with an accepted
       command, reached in the cover task and checked to depth 30).
   * - 5
     - The read gate low time was the only gap rule. A live rise one clock
       after a replay's last beat started a sector whose first Viterbi
       windows needed engines still busy, and prefetched replay beats could
       meet live beats at the input select.
     - High (corrupted decisions)
     - The 8-clock minimum gap is counted at the front-end input between any
       two sectors. Replaying ends when the last beat leaves the prefetch
       buffer. The engine rotation pointer carries across sectors.
     - Live sectors at exactly the minimum gap and a rise inside the gap:
       ``make test-top`` (``back_to_back``, ``late_start``) and
       ``make test-vit`` (back-to-back windows). After a replay:
       ``make test-top`` (``replay_gap``, the live sector exactly 8 clocks
       after the replay's last beat and a rise 5 clocks inside the gap).
   * - 6
     - A replay treated any live read gate as a collision, so good sectors of
       a sequential read were lost until the next revolution.
     - Medium
     - A live read gate pre-empts a replay. The replay's output, if started,
       ends with last and abort, the request stays pending and reruns from
       its first beat, and the live sector starts after the gap.
     - ``make test-top`` (``replay_preempt``). ``make formal-replay``
       (a pre-empted pass is marked and its rerun reads every captured beat
       once and in order, depth 30).
   * - 7
     - A -0.5 UI zero-phase-start jump in one step shortens one clock period
       to 2,930 ps against 3,125 ps sign-off.
     - High
     - The phase word moves by at most 16 steps (1/8 UI, 49 ps) per clock,
       the zero-phase-start move is slewed over up to four clocks, and the
       SDC carries 50 ps of setup uncertainty.
     - Bound assertions on the phase-word step in every simulation
       (``crb_tr_sva``, ``crb_phase_sva``), and ``make test-top``
       (``lock_target``) from +-0.5 UI at +-200 ppm with the move slewed.
   * - 8
     - With unclipped squared branch metrics, path metrics need 22 bits and
       the radix-4 add-compare-select takes about 3.6 ns.
     - High
     - 8-bit clipped branch metrics, 12-bit modulo path metrics, six
       parallel compares and a one-hot select. The target is limited to a
       tap magnitude sum of 127.
     - ``make synth`` for the ACS path slack. ``make test-vit-ber`` for the
       clipping loss.
   * - 9
     - The tentative detector came to about 90,000 cells against a 45,000
       budget.
     - Medium
     - Budget restated. Comparisons narrowed by subtracting the base once
       per lane and plane. The lane count is a parameter.
     - ``make synth`` per-unit cell count.
   * - 10
     - The Viterbi detector and the whole block were far over their area
       figures.
     - Medium
     - Budget restated at about 210,000 cells. The engine count is a
       parameter for reduced-size layout.
     - ``make synth`` per-unit cell count.

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Outcome
     - Covered by
   * - 11
     - A defect throws timing off early in a sector and leaves 200 ppm
       uncorrected, so the buffered samples slide by several UI. During a
       replay the phase word holds, nothing retimes the samples, and every
       pass fails.
     - High (retry cannot recover lost lock)
     - Fixed by replay retiming. A pass runs held or retimed, and in a
       retimed pass the timing loop steers the replay interpolator
       (``crb_itp``) while the phase word holds. The review of that change is
       below (cases 16 to 20).
     - ``make test-top`` (``retimed_lost_lock``, see cases 17 and 21).
   * - 12
     - A read gate rises after the replay's last data beat has reached the
       decoder while pad beats are still being read. The pass was returned to
       pending and ran again, delivering the sector twice unmarked.
     - High (duplication)
     - A pass, and its request, completes when its last beat or sync miss
       leaves the framing stage. A later read gate only stops the pad reads.
     - ``make test-top`` (``replay_preempt_pad``). ``make formal-replay``
       (a pass complete at framing leaves nothing pending, depth 30).
   * - 13
     - ``rst_n`` pulsed in mid-sector moves the phase word by up to 64 steps
       at once and shortens a clock beyond sign-off. The change is also
       asynchronous to the interpolator.
     - High
     - The specification requires the interpolator to resynchronize the
       word and slew every change it sees, including one from reset, at no
       more than 16 steps per clock. The testbench's interpolator model does
       so, and the bound step assertion covers every clock outside reset.
     - ``make test-top`` (``reset_mid_sector``) with the slewing
       interpolator model.
   * - 14
     - A fault in the last beats of sector A is known only after B, started
       at the minimum gap, has overwritten A's capture.
     - High (lost retry)
     - Auto-lock is decided when A's end leaves the framing stage. Each
       capture starts at the word after the previous one and wraps, and a
       later capture is discarded if the earlier sector locks.
     - ``make test-top`` (``replay_lock_after_next``: a sync-miss sector,
       whose auto-lock is also decided at the framing stage, with the next
       sector at the gap). *planned*: the same with a fault detected in the
       last beats.
   * - 15
     - The 8-bit tag wraps while a sector is locked, so after 256 sectors a
       new sector shares its tag and a REPLAY for it replays the old one.
     - High (wrong data delivered)
     - The tag counter skips the tag of the locked sector.
     - ``make test-top`` (``replay_tag_skip``: 260 sectors with tag 1
       locked).

Review of the replay retiming change
------------------------------------

The retiming change (case 11) was reviewed in the same way, by a reviewer who
had only the requirements and the changed plan.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 16
     - A sector starts at +0.4 UI. The live pass measures beats 2 and 3 and
       slews the word by -0.4 UI, so the capture holds early beats at +0.4 UI
       and later ones at about 0. A retimed replay that measured beats 2 and
       3 again moved the interpolator by -0.4 UI and left the data at
       -0.4 UI.
     - High (lock missed on most retimed passes)
     - The capture records the beat at which the live slew took effect, and
       the replay's zero-phase start measures the two preamble beats after
       it. The retimed loop has its own gains for its longer latency.
     - ``make test-top`` (``retimed_lock``: captures at -0.5, -0.25, 0,
       +0.25 and +0.5 UI at 200 ppm, the replay's preamble decisions from
       symbol 256 and its data). Both halves of the lock rule are checked
       since row 54.
   * - 17
     - An asperity at beats 1,500 to 1,560 makes the live loop lose lock from
       beat 1,600 to the end. A recorded loss-of-lock span, replayed as an
       erasure and freeze, covered 70% of the sector.
     - High (the sector the feature exists for is lost)
     - Spans record only thermal asperity, dropout and saturation. Loss of
       lock is sector status and selects the automatic timing mode.
     - ``make test-top`` (``retimed_lost_lock``: five seeds at three defect
       positions, one near the end, every live pass losing lock, the
       replay's erasures only within the recorded spans with lead and
       guard).
   * - 18
     - Six short defects spread over a sector. A fifth span merged into the
       fourth grew it to thousands of beats, and the replay erased and froze
       far more than the live pass.
     - High
     - A fifth span is dropped and the span-overflow status bit is set. The
       replay's own detectors still see that defect.
     - ``make test-top`` (``retimed_six_defects``).
   * - 19
     - At +-1,000 ppm a 5,120-beat capture slips by 41 samples, so a span
       recorded at captured beat 4,800 arrives at output beat 4,795, and a
       two-beat lead started the freeze after the corrupted samples.
     - Medium
     - ``crb_itp`` compares the spans with its own read position in captured
       beats. A retimed pass can be up to six beats longer or shorter than
       its capture.
     - ``make test-itp`` (spans with lead at slipping phases) and
       ``make test-top`` (``retimed_ppm``: +1,000 and -1,000 ppm with a
       defect near the end, the data and ``dec_last`` of the pass, erasures
       within the recorded span with lead and guard). The freeze start
       itself is not observed at the ports.
   * - 20
     - An auto-retry starts about 85 clocks after its sector, too soon for
       firmware to choose a timing mode, so a fixed mode either wasted the
       pass of a lost-lock sector or broke the bit-exact replay of an
       asperity sector.
     - Medium
     - ``ALT_TR_MODE`` selects held, retimed or automatic, where automatic
       is retimed if the captured sector lost lock or never locked.
     - ``make test-top`` (``retimed_auto_mode``).

Findings from the retiming tests
--------------------------------

The retimed tests and a reading of the record rule raised three more cases
after the change was built.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 21
     - A defect that the live detectors flag late drives the live loop more
       than half a UI off inside the recorded span. The retimed pass
       freezes over the span and coasts, so after it the captured samples
       sit at the live loop's excursion, and the pass settles one symbol off
       with hundreds of unerased wrong bits. Any live wandering after the
       defect must also be followed by the retimed loop.
     - High (the sector the feature exists for is lost)
     - The capture records the live phase of every word (the unwrapped
       phase word that sampled it), and a retimed pass takes every live move
       after the slew beat back out of the interpolator phase, slewed at
       16 steps per beat. The retimed loop then sees the disk's own timing.
     - ``make test-top`` (``retimed_lost_lock``, 15 sectors, and the live
       record monitor of every replay test, which checks the record against
       the head model's own phase record). ``make test-itp`` (de-rotation
       vectors) and ``make test-itp-model`` (a wave sampled at moved
       instants comes back on the uniform grid).
   * - 22
     - The slew beat lies in slot 3 or 4 of its buffer word, whose kept
       phase belongs to slot 2, still inside the live slew. The retimed
       zero-phase start then measured beats rotated by up to 32 steps.
     - Medium
     - The word holding the slew beat keeps the slew beat's own phase when
       the slew beat lies past slot 2, and the slew beat is the first beat
       sampled with the word of the slew end.
     - ``make test-itp`` (the slew beat at 0 and in every slot), the live
       record monitor (slew beat and kept phases), ``make formal-replay``.
   * - 23
     - With the live moves taken out, a retimed pass starting its frequency
       at 0 reached 1,000 ppm only about beat 160 and left wrong bits at
       the start of the data. At 200 ppm the replays of sectors with a defect
       at data symbol 600 declared loss of lock after it.
     - Medium
     - A live sector offers its loop frequency as a seed, the capture keeps
       it, and a retimed pass starts its integrator from it.
     - ``make test-top`` (``retimed_ppm``, ``retimed_lost_lock`` with the
       defect at data symbol 600).

Release review
--------------

A review of the RTL and of the known issues before the release raised
the cases below. Each has a top-level test or run that fails on the RTL
before its fix. The cases marked open have no fix yet, and their tests are
listed known failures.

.. list-table::
   :header-rows: 1
   :widths: 4 30 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 24
     - A live sector A records a dropout span and is captured. A live
       sector B shorter than about 70 beats follows at the minimum gap and
       its capture completes before A's status is posted. B then replaces A
       in the buffer, so A's auto-lock on its dropout never fires, A's spans
       are lost, and a sync miss of B locks and replays B instead.
     - High (the faulty sector is never retried, and another one is)
     - A capture that ends before the held sector's status is posted waits
       in Capturing. When the status is posted, the held sector either
       locks on its own faults (the waiting capture is discarded) or the
       waiting capture completes. The fault unit's span record carries the
       sector's tag and goes only to that sector's capture. We chose this
       over carrying the spans in a 16-entry status queue, because A must
       also stay held until its own status for its auto-lock to act, and
       one waiting record costs about 240 flops against about 1,900. A live
       sector that starts while a capture waits is not captured.
     - ``make test-top`` (``spans_follow_1``, ``spans_follow_8``,
       ``spans_follow_64``, ``spans_follow_79``, ``spans_short_next``,
       ``random_spans``), the ``crb_frc_span_sva`` checker, ``make
       formal-replay`` (the cover reaches a take after a wait).
   * - 25
     - One thermal asperity raises and clears its fault several times as the
       measure hovers near the thresholds, so it records several spans and
       can fill all four slots and set the overflow.
     - Medium
     - A new defect run that starts within ``FLT_SPAN_MERGE`` beats of the
       previous span's last beat and shares a fault kind with it is merged
       into that span (row 38). A merged run never counts towards the four
       spans.
     - ``make test-top`` (``spans_asperity``), the ``a_span_merged``
       property of the fault checker.
   * - 26
     - A fault flagged on beats k to m froze every loop one clock after the
       beat left the front end. The LMS and timing loops act on later
       pipeline stages, so they froze 10 to 12 beats early and were released
       while the errors of flagged beats were still in their pipelines. A
       6x overdrive flagged by saturation moved ``RB_GAIN`` from 255 to 231
       within 24 beats of the release with a holdoff of 4.
     - Medium
     - The fault unit sends each beat's freeze with the beat, and each loop
       delays it to the stage where it takes that beat's error (9 clocks for
       the gain, baseline and LMS loops, 3 and 12 clocks for timing
       acquisition and tracking, row 39). The holdoff now counts beats after
       the fault in every loop. The reset holdoff is unchanged.
     - ``crb_loop_freeze_sva`` in every ``make test-top`` test (its own
       reference freeze built from the detector flags, masks and holdoff at
       the front-end input, followed by the specified latencies).
       ``make test-top`` (``freeze_alignment``, ``fault_recovery``).
   * - 27
     - The gain, baseline and LMS loops adapted from the first beat of a
       sector, on the errors of wrong tentative decisions in acquisition and
       on the periodic preamble.
     - Medium
     - ``ADAPT_START`` (0x174) gives the first symbol whose error beat may
       update those loops, in live and replay passes. Its reset value is the
       reset ``TR_SWITCH`` (384).
     - ``make test-top`` (``adapt_start``, ``regmap_settings``).
   * - 28
     - With every tap adapting and the timing loop running, the LMS and
       timing loops can trade the equalizer's delay over a long sector,
       because nothing pins it.
     - Medium
     - The reset ``EQ_ADAPT_MASK`` and ``ALT_EQ_ADAPT_MASK`` are 0x3F7, so
       tap 3 does not adapt. The specification states a bound on the
       coefficient centroid and the sampling phase over the longest sector.
     - ``make test-top`` (``eq_delay_long``). The same sectors with every
       tap adapting also stay inside the bound, so the test shows that the
       bound holds, not that the mask is needed on this channel.
   * - 29
     - With ``EQ_LMS`` [5] set (start from the last adapted values), the
       first sector after reset ran with all-zero coefficients and missed
       its sync mark.
     - Medium
     - The coefficient accumulators reset to the reset table.
     - ``make test-top`` (``lms_source_reset``), the ``a_reset_table``
       property of the equalizer checker.
   * - 30
     - With the reset asperity thresholds (set 64, clear 48) the baseline
       measure of clean random data crosses the set threshold many times a
       sector. The model gives 46 to 51 runs in a clean 400-byte sector, and
       on the Lorentzian loop channel the clean measure reaches about +-330.
       Every run froze the loops and erased its beats.
     - Medium (a user at reset settings loses clean data to erasures)
     - ``FLT_TA`` and ``ALT_FLT_TA`` reset to set 400, clear 200, the
       values the fault tests were already using.
     - ``make test-top`` (``loop_reset_faults``: two clean 4,096-byte
       sectors through the closed-loop head model with every fault register
       at its reset value raise no fault, lock and deliver the written data;
       ``regmap_settings`` reads the reset values).
   * - 31
     - A replay pass that started had no stated end. The replay proof showed
       only that a request never ends twice or silently, so a reader or
       framing stage that stalled would hang the pass with no check
       failing.
     - Medium
     - The specification bounds the pass: it posts its status by clock
       *c* + 3 + *N* + *X* + *Q* after it starts (Pass duration).
     - ``make formal-replay`` (tasks ``lemmas`` and ``bound`` prove the
       bound by induction with abc pdr at the 10-beat buffer),
       ``a_pass_progress`` of the replay checker at full size in every
       ``make test-top`` test.
   * - 32
     - The interpolator's raw buffer has 90 samples of headroom for a
       forward slip, but no bound on the slip of a pass was stated, so an
       overrun could not be ruled out.
     - Low (the bound was 69.7 samples at the retimed limit of that time,
       81.2 since row 60)
     - The specification derives the largest net slip of a pass from the
       retimed integrator limit, the proportional path, the zero-phase start
       and the de-rotation of a live loop inside its limit (Slip bound).
     - ``a_slip_headroom`` of the interpolator checker, ``make test-top``
       (``retimed_slip_limit``: 4,864-byte sectors at +1,000 and -1,000 ppm
       with the live word turning at -500 and +500 ppm, net slips of 60
       samples, every byte delivered).
   * - 33
     - A retimed pass that slips forward by *D* samples runs out of captured
       samples up to 12 + *D* symbols before the end of its capture, and the
       sector's last written symbols lie after the read gate. With the live
       pad of the tests (24 symbols) the last byte of such a pass was lost,
       reported as a short sector with erased bits.
     - Medium
     - The capture goes on for ``CAPT_TAIL`` beats after the sector's last
       beat (0x1E8, reset 12), taking whatever the ADC delivers. A held pass
       reads only the sector's *N* beats. A retimed pass reads the tail as
       look-ahead and ends at beat *N* - 1, so it gives the live pass's *N*
       beats while *D* + 4 < 8 ``CAPT_TAIL``, and 10 beats covered the
       slip bound of that time (11 since row 60). The tail stops early
       only where it would wrap onto the capture's first word, and fault
       detection and spans never see tail beats. The extra-pad rule of
       the specification is removed.
     - ``make test-top`` (``retimed_slip_short_pad`` at -1,000 ppm,
       ``tail_retimed_ppm``, ``tail_buffer_end``, ``tail_next_sector``,
       ``tail_zero``, ``tail_held_exact``, ``retimed_tail_buffer_end``),
       ``make test-itp``. The +1,000 ppm case of
       ``retimed_slip_short_pad`` passes since the fix of row 41.
   * - 34
     - A sector starting at +0.20 UI at -200 ppm kept its zero-phase-start
       error of about 0.07 UI, plus drift, until the first acquisition
       correction reached the samples at symbol 288 to 312. Its phase was
       0.091 UI off after symbol 256, against the 0.1 UI tolerance.
     - Medium (a lock margin of 0.009 UI)
     - The second preamble DFT is added on its way into the CORDIC, the
       CORDIC takes three rotations per stage, and the move enters the
       phase accumulator with its angle. The first correction now reaches
       the samples at symbol 240 to 264. The plan's 216 is not reachable
       with the DFT, CORDIC and word registers and the 4-clock external
       delay.
     - ``make test-lock-many`` (202 sectors over -0.5 to +0.5 UI at +200 and
       -200 ppm), ``make test-top`` (``lock_target``, ``retimed_lock``,
       ``held_acquisition_limit``).
   * - 35
     - On a machine with two cores, ``.ci/run`` (pinned with ``taskset -c
       0,1`` on a clean clone with an empty home folder, while other jobs
       loaded the machine) failed: ``make mutants`` ran past the 1,800 s
       limit of a CI step with 3 of its rows left, after 51 minutes in all.
       The coverage runs and the mutants used fixed job counts (four and
       six) whatever the core count.
     - Medium (a failing CI run does not land)
     - Every parallel run takes its job count from the core count
       (``JOBS``), the top-level tests run side by side, and the mutant run
       has a limit of its own (``MUTANTS_TIMEOUT``, 5,400 s).
     - ``.ci/run`` pinned to two cores (``taskset -c 0,1``). The README
       (CI time) says which runs were timed.
   * - 36
     - Laid out alone, ``crb_frc`` and the RAM wrapper ``crb_ram_sp`` fail
       hold repair after the clock tree. Their inputs are constrained with a
       minimum delay of 0 against the ideal clock, while the tree reaches
       their flops and macros 200 to 370 ps late, so every registered input
       needs that much delay. The repair stops at its buffer limit
       (RSZ-0060) with -162.9 ps (``crb_frc``) and -310.5 ps
       (``crb_ram_sp``) left.
     - High for sign-off (no layout of these units)
     - The input delays now follow the clock arrivals that CTS gave the
       laid-out units: a minimum of 100.1 ps (the earliest arrival, 67.9 ps,
       plus the fastest clock-to-Q at BC, 32.2 ps) and a maximum of 1,351.5
       ps (30 % of the period plus the latest arrival, 414.0 ps at the RAM
       macros). The RAM macros' clocks still arrive about 300 ps after the
       earliest flops, so ``crb_ram_sp`` takes its requests on the falling
       edge. The setup miss of ``crb_frc`` that these delays exposed
       (8.15 ps at WC) is row 43 and is fixed there.
     - ``make pnr-crb_frc`` and ``make pnr-crb_ram_sp``. The README
       (Layout) gives their results and the RTL and SDC of each run.
   * - 37
     - With ``EQ_LMS`` [5] set, a coefficient table committed by firmware
       was never used. The adapted set held the reset table after reset,
       so the first sector, and every later one, started from the reset
       table or from the adapted values.
     - Medium (firmware cannot choose where adaptation starts)
     - A commit that follows a write to any of ``EQ_COEF0`` to
       ``EQ_COEF9`` since the previous commit makes the next sector start,
       live or replayed, load the table whatever its source setting. Later
       sectors go on from the adapted values, and a commit without a
       coefficient write does not reload. Any write counts, so firmware that
       rewrites the whole register set before each commit restarts
       adaptation each time.
     - ``make test-top`` (``lms_source_reset``, ``lms_source_replay``), the
       reload properties of the register and equalizer checkers.
   * - 38
     - A 64-code asperity at ``FLT_TA`` 400/200 recorded two spans when its
       fault stayed clear for longer than ``FLT_HOLDOFF`` (8 beats) on its
       decaying tail (3 of the 40 sectors of ``spans_asperity``). Merging
       them by a longer holdoff would freeze the loops for as long.
     - Medium
     - Span merging has its own distance, ``FLT_SPAN_MERGE`` (0x220, reset
       40 beats, the smallest that merges every one of the 40 sectors), and
       ``FLT_HOLDOFF`` keeps only the loop release. Live sectors and replay
       passes use the active value. Spans of separate defects up to 40
       beats apart are now joined (listed in the README).
     - ``make test-top`` (``spans_asperity``: 40 sectors with one span each,
       pairs 52 and 28 beats apart recording two and one span;
       ``random_spans`` with distances 0, 8 and 40), ``a_span_merged``.
   * - 39
     - The loop freeze checker read each loop's own update strobe, so it
       checked the freeze and not the schedule, and no test showed the
       update of the beat just before a fault. Once the checker traced each
       update to its beat through the sideband, a saturation burst on
       preamble beats 26 to 30 with a holdoff of 4 showed timing acquisition
       freezing two beats late: the loop took the errors of the frozen beats
       26 and 27 and dropped those of beats 35 and 36. The acquisition error
       is formed four clocks after its beat leaves the front end, since the
       shorter zero-phase start, while the freeze delay and the
       specification's Coasting paragraph still said six.
     - Medium
     - The acquisition freeze delay in ``crb_tr`` is 3 clocks behind the
       freeze's arrival (4 after the front end), and the specification says
       four clocks. The checker numbers every beat on the sideband, decides
       from the registers alone whether each loop is offered a beat, and
       asserts for the gain, baseline, LMS and timing loops that the beat
       just before a flagged beat and the first beat after the holdoff
       update the loop, that no frozen beat does, with a cover point for
       each edge of each loop.
     - ``crb_loop_freeze_sva`` in every ``make test-top`` test (eight edge
       covers, all hit by ``make coverage``); ``make test-top``
       (``loop_freeze_edges``, ``loop_freeze_acquisition``). Planted
       one-beat shifts of the front-end, LMS and tracking freeze lines on
       copies were each caught.
   * - 40
     - A sector entering at the minimum gap lands inside the previous
       sector's tail, so a capture per sector would either miss it or need
       two writers to the RAM.
     - Medium
     - The capture writes one stream of beats. A capture that starts inside
       a tail starts at the slot the tail has reached, so shared beats are
       written once, and its reader and records carry that start slot. A
       pass cannot start while a tail is being written.
     - ``make test-top`` (``retimed_tail_start``, ``retimed_tail_next``,
       ``tail_next_sector``, ``tail_buffer_end``).
   * - 41
     - A retimed pass at +1,000 ppm that gets no frequency seed (the live
       loop off) acquires only on beats 33 to 47, because ``TR_SWITCH``
       counts from the start of the pass while its zero-phase start
       measures the beats after the recorded slew beat. Tracking pulls in
       the rest, the phase stays up to 0.21 UI off until about beat 226, and
       two data bits come out wrong and unerased.
     - High (unerased wrong bits on a retry)
     - A retimed pass whose capture offers no seed measures a second
       zero-phase-start pair 16 beats after the first (``crb_tr_drift``),
       sets *F* from the drift between them, moves again with a lead of
       12.5 clocks at the new *F* (a retimed beat shows the accumulator 7
       clocks late), and starts its schedule from that move. No setting of
       the alternate gains had met the lock rule, and counting
       ``TR_SWITCH`` from the slew beat had not cured it. Without the lead
       the +1,000 ppm case gave 11 wrong bits.
     - ``make test-top`` (``retimed_slip_short_pad`` at -1,000 and +1,000
       ppm, 0 wrong and 0 erased bits). ``crb_tr_sva`` checks that no
       detector error is used and *F* holds while the pass waits for its
       second pair. Rows 44 and 45 are what remains.
   * - 42
     - Two mutant rows left the table with their lines, and no row sat on
       the logic added for the release (the per-stage freeze delay lines,
       the adaptation start compare, the capture wait and release, the span
       merge distance and the capture tail).
     - Low
     - 23 rows chosen by hand on that logic (M047 to M069), each naming the
       top-level test that kills it. Their first runs left four survivors,
       each a missing test: a waiting capture's own span record, the lock
       state kept with each capture, a timing freeze during acquisition and
       merging across fault kinds. ``spans_wait_own``,
       ``capture_lock_state``, ``freeze_acquisition`` and
       ``spans_merge_kinds`` were added, and ``spans_merge_edge`` checks the
       exact edge of the merge distance. ``freeze_acquisition`` did not
       catch the late acquisition freeze of row 39, because the checker of
       that time assumed the same delay. It is now the holdoff-3 sector of
       ``loop_freeze_acquisition``, and M060 is killed in that test's
       holdoff-4 sector (``a_timing_frozen_error``, run alone with
       ``MUTANT_ROWS=M060 tools/mutants_run.sh``).
     - ``make mutants`` (rows M047 to M069).
   * - 43
     - ``crb_frc`` missed setup by 8.15 ps at WC after routing, on the path
       from ``regs_flt_sat`` through the saturation count compare to
       ``frc_beat_fault``. A path from an input to an output of a unit has
       only 786 ps between the port delays, and the fault settings,
       the saturation and dropout compares and the mask all lay on it.
     - Medium
     - The fault detectors read a copy of their settings taken one clock
       after the active set. A commit is applied only on a drained clock,
       and the first beat sampled in that clock reaches the detectors four
       clocks later, so no beat sees the delay. ``crb_frc_fault_sva``
       checks that the copy equals the active set at every judged beat. The
       saturation and dropout compares are formed from registers, so the
       beat's own full-scale count, envelope compare and first-beat flag
       join them only in the last gates. Paths from the front-end measures
       and ``tr_lol`` to ``frc_beat_fault`` remain, because they carry the
       beat's own measures in its own clock.
     - ``make pnr-crb_frc`` (README, Layout) and ``make test-top``. The
       flow's synthesis and floorplan of ``crb_frc``, timed from inputs to
       outputs in OpenSTA at WC outside the make targets, met setup on the
       path from ``sfe_fullscale`` to ``frc_beat_fault``.
   * - 44
     - A retimed pass without a seed at 1,000 ppm set *F* to the limit
       *L* = 67,109, which equals the offset, so its integrator had no
       headroom, and at 500 ppm *F* swung between about 22,000 and 46,000
       with the period of one raw-sample slip. The pair estimate was noisy
       and biased, because the first move was counted in whole steps while
       the interpolator applies it in 1/32 UI rows.
     - High (erasures on a retry that should be clean)
     - *L* is 83,886 (1,250 ppm), and the drift counts the phase that the
       interpolator applied to the second pair. The swing is row 55. What
       remains is listed there.
     - ``make test-top`` (``retimed_noseed_ppm``, a listed known failure,
       with its figures in the README).
   * - 45
     - With ``ZPS_EN`` = 0 a retimed pass without a seed made no move, and
       because its schedule started from the second pair, acquisition got
       about one beat before ``TR_SWITCH``, so tracking started up to
       0.5 UI off and 5 of 6 passes missed the mark.
     - High (a missed sync mark on a retry)
     - A pass without a seed makes the estimate's move whatever ``ZPS_EN``
       is, and a ``ZPS_EN``-clear pass that makes no estimate acquires from
       beat *b* + 1. Without the move, 6 of 16 probe passes gave 1 to 336
       unerased wrong bits.
     - ``make test-top`` (``retimed_noseed_zps_off``, which passes after
       the fix of row 65: 6 of 6 passes locked by both halves, worst
       0.099 UI).
   * - 46
     - The bound checker ``a_itp_idle`` required the replay phase to hold
       at 0 from the clock the pass flag falls, while the specification
       lets the accumulator add *F* until the second clock after the pass's
       last beat. A pass that wraps to phase 0 in its last beat stopped
       the run.
     - Low (checker)
     - The checker holds the phase at 0 once the pass flag has been low
       for three clocks.
     - ``make test-top`` (``retimed_noseed_ppm`` runs all 23 passes).
   * - 47
     - The fault detectors read a copy of their settings one clock after
       the active set (row 43), so a commit whose copy falls in the clock
       that samples a sector's first beat could leave that sector's first
       beats judged with the old settings. The same holds for a pass
       started next to a commit and for the first sector after a reset.
     - Medium
     - None needed. The first beat reaches the detectors four clocks after
       it is sampled, and a pass starts only after the copy.
     - ``make test-top`` (``fault_settings_commit_edge``,
       ``fault_settings_replay_commit``, ``fault_settings_after_reset``:
       the copy clock and the clock before it, both ways round, for every
       live fault setting and for ``ALT_FLT_TA``, ``ALT_SPAN`` and
       ``FLT_DROP`` in a pass).
   * - 48
     - On two cores ``.ci/run`` needed about 4,500 s even with its work
       spread perfectly, because the test step ran its targets one at a
       time and every mutant recompiled its whole model.
     - Medium
     - Verilator's C++ goes through ccache with one object per generated
       file, the inputs that several targets read are made once, every
       target then runs in a pool of ``JOBS`` slots longest first, and
       the mutant baselines start from the made stimulus.
     - ``.ci/run`` pinned to two cores (``taskset -c 0,1``). The README
       (CI time) says which runs were timed.
   * - 49
     - A retimed pass without a seed measured its second pair on beats
       *b* + 17 and *b* + 18, and no rule tied the preamble length to that,
       so a legal preamble of 256 symbols would give *F* from the sync mark
       or data.
     - High (a lost retry)
     - A pass estimates only when 8 x (*b* + 19) <= ``TR_SWITCH``, so both
       pairs lie before ``TR_SWITCH``, which must not exceed the preamble,
       and otherwise runs as a pass with a seed of 0. ``a_drift_fits``
       checks it. The fallback still missed the lock target at 1,000 ppm
       (row 57). The rules of rows 57 and 65 have since replaced this fit
       rule.
     - ``make test-top`` (``retimed_noseed_short_preamble``: the passes
       whose preamble ends at 8 x (*b* + 19) deliver every byte and lock).
   * - 50
     - The zero-phase-start pairs ignored the timing freeze, so a fault or
       a recorded span on a measured beat set a wrong *F*, which nothing
       integrates away.
     - High (a lost retry)
     - A timing freeze on a measured beat drops the estimate, *F* stays 0,
       and the loop pulls in the offset. ``a_drift_freeze_drops`` checks
       it. A freeze on the first pair still lets the move follow the
       frozen samples (row 58).
     - ``make test-top`` (``retimed_noseed_freeze``, a listed known
       failure, see row 58).
   * - 51
     - The lead of the second move added a path of about 57 generic gate
       levels from the CORDIC angle register to the replay accumulator, and
       the drift block repeated the pair spacing and the retimed limit of
       ``crb_tr`` as constants of its own.
     - Low
     - The lead is formed from *d* beside the clamp (66 to 49 generic gate
       levels from the angle to the accumulator in a scratch synthesis of
       the unit), the constants are ``crb_defs.vh`` entries, and one named
       wire replaces the repeated replay-and-retimed term.
     - ``make pnr-crb_tr`` (see the README) times the unit after routing.
   * - 52
     - A read gate first sampled high in the first clock after the reset
       release started no sector, one raised a clock later started one, and
       the specification did not say which was meant.
     - Low (specification gap)
     - "Clock and reset" now says that a gate high in the first clock
       counts as already high, and that a sector starts only on a high
       sample that follows a low sample taken after the release. No RTL
       change.
     - ``make test-top`` (``reset_gate_edge``: resets while idle, in a live
       sector and in a replay pass, the gate first high in clock 1, 2 or 3
       or held high through the reset, an APB read in the first clock).
   * - 53
     - ``CNT_FAULT`` and ``IRQ_STATUS.FAULT`` ("any fault") could mean an
       active fault kind or a flagged beat. A saturation without its erase
       bit and a replay pass flagged only by its recorded spans differ
       between the two readings, so the fault-settings tests skipped those
       reads.
     - Low (specification gap)
     - Both count a posted status with ``SECT_STATUS.FAULT`` set, defined
       once in the ``CNT_FAULT`` row. No RTL change.
     - ``make test-top`` (``fault_settings_commit_edge`` and
       ``fault_settings_replay_commit`` now read both in every case).
   * - 54
     - Retimed passes were judged by their preamble decisions alone, so a
       pass whose sampling phase stayed 0.12 to 0.16 UI off its settled
       value after the lock symbol counted as locked.
     - Medium (lock target not checked on retimed passes)
     - The testbench rebuilds the phase of every replayed symbol from
       ``tr_itp_phase``, the offered live record and the head model's
       record, and ``XRPLLOCKCHK`` applies both halves of the lock rule.
       It found the design cases of rows 44, 45, 55 and 66.
     - ``make test-top`` (``XRPLLOCKCHK`` in ``retimed_lock`` and every
       retimed test without a seed, the listed ``retimed_seed_kept``,
       ``retimed_noseed_next`` and ``retimed_noseed_ppm`` among them, with
       their figures in the README).
   * - 55
     - A retimed pass at a large offset did not hold its phase within
       0.1 UI. At +-500 ppm the phase swung by about 0.13 UI, and *F* by
       about 10,000 either side of the offset, with the period of one
       raw-sample slip, also with a noise-free channel. The Mueller-Muller
       detector's zero moves with the interpolator row (about 0.046 UI
       times the sine of one turn of the row with the Kaiser 10.0 table, in
       an open-loop scratch run), because the rows' delay error grows above
       half the Nyquist frequency, where the equalizer boosts. A pass at an
       offset turns through every row once per slip, and the retimed loop
       at the reset alternate gains (about 22 clocks, phase margin about 28
       degrees in a linear model) doubles a disturbance that repeats every
       250 beats.
     - High (retries of good sectors erased or off the lock rule)
     - The table's window shape is 4.0, chosen for the row delay error up
       to 0.625 of the Nyquist frequency, which the table's generator
       prints. About 0.03 UI of the detector offset has another cause, not
       found, and the loop's peaking remains. A seeded pass at +-1,000 ppm starts from half the offset
       and pulls in the rest only after the lock symbol. Other tracking
       gains shrink the swing but slow the pull-in, and a table with rows
       moved to cancel the measured offset was tuned to this channel and
       delivered 10 wrong bits unerased in one pass, so neither was taken.
     - ``make test-top`` (``retimed_noseed_ppm``, ``retimed_seed_kept``,
       ``retimed_noseed_next``, ``retimed_noseed_sweep``, listed known
       failures). ``python3 dv/model/itp_coef.py --delay`` prints the row
       delay error.
   * - 56
     - Timing slips reach the decoder as wrong bits with no erasure. Steps
       of 0.25 to 0.6 UI are declared 141 to 389 symbols late (2 to 121
       wrong bits unerased), a whole-symbol step is never declared (every
       later bit is one symbol early or late), and a 0.5 UI step inside a
       fault that freezes timing was never declared, because the freeze
       disarmed the threshold rule (313 to 841 wrong bits unerased).
     - High (data corruption)
     - In part. An armed rule stays armed through a timing freeze, which
       restarts only its counts, so a step inside the freeze is declared
       once the loop is out of the coast. A bound on the errors after a
       coast before the rule rearms was tried first and rejected, because
       harmless coasts in retimed replays also stay unarmed. Near half a UI
       the Mueller-Muller error sits at the unstable zero of its S-curve,
       so *M* stays low while the decisions are wrong, and no threshold on
       *M* has margin (clean armed sectors reach *M* = 939 against 1,024).
       A second rule now declares on the swing of the decision error
       against the level of the ideal samples (interface specification,
       Lock and loss of lock), and every fractional step of the slip tests
       is declared within the reach of its erasures (row 74). A
       whole-symbol step leaves the sampling phase and the decisions right
       and is not visible to timing recovery, only to a second mark or the
       decoder.
     - ``make test-top`` (``slip_erased``, ``slip_sweep`` and
       ``slip_after_coast``, ``slip_declared``, listed for the whole-symbol
       steps alone, ``coast_no_false_lol``, harmless coasts of 30 to 400
       beats in 35 sectors with no loss of lock at the reset settings, and
       ``lol_clean_guard``, clean sectors at up to 200 ppm and 1.0 codes of
       noise with no loss of lock), and ``a_lol_threshold`` and
       ``a_lol_swing`` in the timing checker.
   * - 57
     - A retimed pass without a seed whose ``TR_SWITCH`` was below
       8 x (*b* + 19) made no estimate and ran from *F* = 0. With a
       256-symbol preamble and ``TR_SWITCH`` 240 the +1,000 ppm pass
       delivered 5 wrong bits unerased before it posted loss of lock.
     - High (wrong bits on a retry)
     - In part. Where a 16-beat estimate cannot move the phase before
       ``TR_SWITCH`` (row 65), the pass estimates over 8 beats (an estimate
       needs 8 x (*b* + 11) <= ``TR_SWITCH``), with *F* and the lead scaled
       to the shorter distance and the drifts of two pairs added (row 73).
       Both 256-symbol passes now deliver every byte, and the README gives
       which of them meet the phase half of the lock rule. The noise of the
       pairs' phases weighs more over 8 beats, and at +1,000 ppm the worst
       point lies on beats that the first move has not reached. The
       estimate is applied in the clock its angle arrives, because one or
       two pipeline clocks cost the -1,000 ppm pass a wrong bit in a
       scratch run.
     - ``make test-top`` (``retimed_noseed_short_preamble``, a listed
       known failure, and ``retimed_short_estimate``), ``a_drift_schedule``
       and ``a_drift_second_move`` in the timing checker, mutant M090.
   * - 58
     - A dropout on the first measured pair, frozen by its span, still
       moved the phase from the dropout's samples, and the freeze kept
       acquisition errors out until about beat *b* + 11. At 0 ppm from
       +0.30 UI the pass delivered 437 wrong bits unerased and posted loss
       of lock. With a freeze on the second pair *F* stayed 0, and the loop
       alone missed the phase half of the rule (0.124 UI at +500 ppm with a
       late loss of lock).
     - High (wrong bits on a retry)
     - In part. Only the first free pair makes the zero-phase-start move,
       so a frozen pair never moves the phase, and the estimate completes
       on the first free pair whose partner 16 pairs before is free, so a
       frozen partner moves the estimate to a later pair (row 72, which
       replaced the grid of candidate pairs first chosen here). The second
       move sets the replay phase outright, so the first move is never
       counted twice. A pass whose free pairs all lack a free partner
       still leaves *F* at 0 (row 82 gives the pass that has no free
       pair). Passes of ``retimed_noseed_freeze`` and
       ``retimed_spare_fallback`` miss the phase half of the rule, as the
       README gives. A seeded pass, or one without room to estimate, still
       makes its first move from a frozen first pair.
     - ``make test-top`` (``retimed_noseed_freeze`` and
       ``retimed_spare_fallback``, listed known failures),
       ``a_drift_freeze_drops`` and ``a_drift_first_move`` in the timing
       checker.
   * - 59
     - With ``LOOP_EN`` = 0 and ``ZPS_EN`` = 1 the zero-phase-start move was
       measured on beats sampled with the previous sector's word but added
       to ``TR_PHASE``, which the accumulator loaded at *c0* - 1. After a
       sector that left the word at 0x56 the preamble landed 0.33 UI off and
       a 0 ppm sector missed its mark.
     - Medium (a missed sector with the loop off)
     - A live sector start with ``ZPS_EN`` set no longer loads
       ``TR_PHASE``, so the move lands the preamble at ``TR_ZPS_TARGET``
       from whatever word the previous sector left, as with the loop on.
       ``zps_half_turn_down`` was written to the old load and was rewritten
       to start each run from a sector that loads ``TR_PHASE`` with
       ``ZPS_EN`` clear.
     - ``make test-top`` (``live_zps_loop_off``, ``zps_half_turn_down``),
       ``a_zps_loop_off_no_load`` in the timing checker, mutant M081.
   * - 60
     - The retimed limit of 1,250 ppm raises the slip bound to 81.2
       samples, 8.8 below the interpolator's headroom (20 before), and the
       capture tail then needs 11 beats, so the reset ``CAPT_TAIL`` of 12
       leaves one beat of margin.
     - Low
     - None. The bound still holds while neither integrator is held at its
       limit.
     - ``make test-top`` (``retimed_slip_limit``, the headroom checker
       quiet).
   * - 61
     - A mutant row that names one top-level test shared the baseline of
       the whole suite, which passes with its listed known failures, so a
       row whose test had become a known failure counted every mutant as
       killed. Four rows named ``retimed_noseed_next`` when the phase check
       made it fail. A mutant whose test model failed to build also counted
       as killed.
     - Medium (kills that prove nothing)
     - The runner takes such a row's baseline as failed unless that test
       itself passed in it, and builds the model before the test, so a
       build failure is recorded as no-build. Rows M072, M073, M076 and
       M077 name ``test-top``.
     - ``make mutants``.
   * - 62
     - Sector A declares loss of lock and is not auto-locked, and sector B
       right after it locks and is captured. B's first beats were taken
       while ``tr_lol`` still showed A's loss, so B's
       ``BUF_STATUS.LOCK_LOST`` read 1, and with the automatic
       ``ALT_TR_MODE`` its retry ran retimed instead of held.
     - Medium (a wrong retry mode and status)
     - The capture counts ``tr_lol`` only from its own first beat at the
       front-end output on. This relies on the minimum gap, which keeps any
       other sector's first beat out of the front end meanwhile.
     - ``make test-top`` (``buf_lol_carry``), ``a_capture_lock_lost`` in
       the replay checker, mutant M082.
   * - 63
     - LOCK during a capture, then a RELEASE that reaches the buffer in the
       clock the capture ends, or in the clock a waiting capture completes
       when the older sector's status is posted. The sector stayed Locked
       with no ``BUF_ERR``, so firmware took the buffer for released and
       captures stopped.
     - Medium (captures stop until another command)
     - An accepted RELEASE in that clock withdraws the capture's LOCK, so
       the sector becomes Held, as the race table gives.
     - ``make test-top`` (``release_at_capture_end``, a sweep of the
       RELEASE over nine clocks around the capture end, and
       ``lock_at_capture_start``), ``a_release_at_take``, mutant M083.
   * - 64
     - A pass pre-empted before its first beat closes with one beat, which
       repeated the last interpolator output. After a pass with a dropout
       and a one-beat dropout setting that beat posted the dropout kind
       with ``FAULT`` set and counted in ``CNT_FAULT``.
     - Low (a false fault count)
     - The beat carries zero codes and no full-scale flags, and no fault
       detector judges it.
     - ``make test-top`` (``preempt_blank_close``, three held passes cut
       before their first beat with a one-beat dropout setting),
       ``a_blank_codes`` and ``a_blank_no_fault`` in the replay checker.
   * - 65
     - A retimed pass without a seed chose 16 beats between its pairs
       whenever both pairs fit below ``TR_SWITCH``, but its second move and
       *F* reach the interpolated samples only at beat *b* + 30. Until then
       *F* is 0 and the phase drifts at the whole offset, so a pass with a
       slew beat of 19 at the reset ``TR_SWITCH`` of 384 started tracking
       up to 0.36 UI off (worst points at symbol 391 in
       ``retimed_noseed_ppm``, ``retimed_noseed_sweep`` and
       ``retimed_noseed_zps_off``, with 1 and 3 preamble decision errors).
       Traces of *F*, the replay accumulator and the applied phase showed
       that the estimate acts when the specification says.
     - Medium (retries off the lock rule)
     - A pass completes a 16-beat estimate only on a pair *e* <= *B* - 12
       (*B* = ``TR_SWITCH`` / 8), so that the second move reaches the
       samples below ``TR_SWITCH``, and estimates over 8 beats otherwise
       (Frequency estimate in the interface specification, which row 72
       gave its present form). ``retimed_noseed_zps_off`` passes, and some
       passes of ``retimed_noseed_sweep`` that estimate over 8 beats miss
       the rule instead. A move of more than 31 steps still lands one or
       two beats later, and the 8-beat second move can land after
       ``TR_SWITCH`` too.
     - ``make test-top`` (``retimed_noseed_zps_off``, and the listed
       ``retimed_noseed_ppm`` and ``retimed_noseed_sweep``),
       ``a_drift_schedule`` in the timing checker.
   * - 66
     - A retimed pass at +-1,000 ppm of a capture whose live loop offered a
       seed pinned at +-33,554 (of the wrong sign when ``TR_FREQ`` sits at
       the opposite limit) does not estimate, and is 0.130 to 0.153 UI from
       its settled phase after ``TR_SWITCH``. Every bit is delivered right.
     - Medium (retries off the lock rule)
     - Open. A rule that takes a pinned seed for no seed where the preamble
       allows an estimate was tried on a copy: 2 of the 3 passes then
       locked (worst 0.107 UI), but ``late_seed``, which expects a pinned
       seed to start *F* of a pass at 0 ppm, failed (its estimate came out
       at 15,360). The two rules cannot both hold, so the specification
       keeps the seed.
     - ``make test-top`` (``retimed_seed_kept``, a listed known failure,
       and ``late_seed``).
   * - 67
     - Two live sectors at the minimum gap with the loop tracking from
       symbol 0. The tracking error formed in the second sector's clock
       *c0* still passed the first sector's windows, which close only at
       the end of that clock, so ``RB_FREQ`` read ``TR_FREQ`` plus the old
       integral step from *c0* + 2 until the sector's own first error, and
       *A* took the old proportional step.
     - Medium (the next sector starts off its programmed frequency)
     - A timing error formed from *c0* on belongs to the new sector and is
       not used before its schedule opens. The lock detector already
       restarted in *c0*.
     - ``make test-top`` (``tr_restart_next``, ``RB_FREQ`` and
       ``RB_PHASE`` read in the first clocks of the second sector).
   * - 68
     - Live sectors of 1 to 4 beats at the minimum gap, and retimed passes
       cut in their first beats, with the gain, baseline and LMS loops on.
       The first error beat of a sector shorter than the pipeline arrives
       after the next sector has entered, and its first-beat flag was taken
       for the start of that sector, so the short sector's errors updated
       the next sector's loops (``RB_BASELINE`` 0x3FF where 0 was due).
     - Medium (wrong loop state at a sector start)
     - The front end and the LMS loop count the sector starts still on
       their way to the error stage, and a first error beat takes the loops
       only when its own start is the last one. The timing loop and the
       lock detector select errors by the schedule of the sector at the
       front-end output and drop them except in *c0* (row 67).
     - ``make test-top`` (``loop_owner_short``, ``loop_owner_preempt``),
       ``a_gain_offered_only``, ``a_blw_offered_only`` and
       ``a_lms_offered_only`` in the loop freeze checker.
   * - 69
     - A held sector with ``CAPT_TAIL`` = 31, and a sector of 1 to 3
       beats that starts in its tail and waits for its status, discarded
       by a LOCK or REPLAY of the held sector. The later capture's last beat
       replaced the one tail count with its own grant, and the discard
       zeroed it, so the rest of the held sector's tail, which a retimed
       pass reads as look-ahead, was never written.
     - Medium (stale look-ahead in a retimed retry)
     - The rest of the earlier tail is kept beside the later capture's
       count and takes over at the discard. A word that holds beats of the
       earlier tail is always written, closed by one more beat where
       nothing else would finish it. The open word of a waiting capture
       that holds none of them is dropped, and the next capture starts in
       that word.
     - ``make test-top`` (``tail_discard_held``, and ``tail_discard_sweep``
       over 492 discard clocks), ``a_stream_beat`` and ``a_raw_data`` in
       the replay checker.
   * - 70
     - ``a_drift_second_move`` fired on retimed passes without a seed cut
       55 to 60 clocks after their start. The checker kept the second move
       scheduled past the pass's last beat, where the estimate is dropped.
     - Low (checker)
     - The checker drops a scheduled second move at the pass's last beat.
     - ``make test-top`` (``drift_cut_late``).
   * - 71
     - An asperity of 40 codes decaying over 300 symbols, at -21 ppm with
       the baseline loop on and every lock and fault register at its reset
       value. The asperity fault clears at about 12 codes of baseline, the
       tail still offsets the equalized samples, and the armed threshold
       rule took the tracking errors of the wrong decisions that followed.
       Loss of lock was declared with the phase right, erased the rest of
       the sector and froze the gain, baseline and LMS loops.
     - High (a recoverable sector lost)
     - The tracking error of an asperity beat disarms the threshold rule,
       which is armed again by its own count. The acquisition limit is
       applied ``FLT_LOL[31:16]`` beats after the last asperity beat, and
       not at beat ``FLT_LOL[31:16]`` of a sector that has had an asperity
       beat before it (row 80). The swing rule stays armed, does not judge
       asperity beats and does not declare in a window of 50 used tracking
       errors after the last one, or 96 with the baseline loop of the pass
       off (row 81). The specification states the asperity model and the
       settings of the recovery target.
     - ``make test-top`` (``asperity_lol_recovery``,
       ``asperity_lol_recovery_blw_off``, ``asperity_recovery_peak``,
       ``coast_no_false_lol``, ``coast_no_false_lol_peak``,
       ``retimed_lost_lock``), ``a_lol_cause``, ``a_lol_limit`` and
       ``a_lol_swing`` in the timing checker, mutant M088.
   * - 72
     - A retimed pass without a seed with a timing freeze on the first
       beat of every candidate pair (a full-scale sample every 8 beats
       from *b* + 1, saturation freezing timing only) made no estimate.
       *S* came two clocks after the last frozen pair, so acquisition saw
       about five beats before ``TR_SWITCH``, and tracking started from
       *F* = 0 at +-300 ppm and from the captured phase. Passes missed the
       sync mark or delivered up to 459 wrong bits unerased. A defect over
       the preamble freezes the pairs the same way.
     - High (data loss and corruption on a retry)
     - Every pair of adjacent beats from *b* + 1 on is measured, and its
       phase without the applied phase is kept in a 16-entry history. The
       first free pair makes the zero-phase-start move, and the estimate
       completes on the first free pair whose partner 16 pairs before is
       free, so a freeze moves the pairs by one beat instead of eight. The
       spare and the candidate grid are gone. In
       ``retimed_frozen_pairs``, where each full-scale sample is clipped at
       the rail of its own sign, 7 of 8 passes deliver every byte and a
       different 7 lock. The wrong bits left that the testbench names lie
       at the clipped samples, which saturation does not erase with that
       mask. One pass misses the sync mark, one of whose symbols is
       clipped in every pass. In that pass the clipped symbol, sampled
       near -1 code, makes three wrong bits in a row in the mark against
       an ``ALT_SYNC_TOL`` of 2 while the pass stays locked, so the miss
       is the forced sample's and not the loop's. A pass whose free pairs
       all lack a free partner still leaves *F* at 0, and a pass with no
       free pair up to its set point takes its frozen pairs (row 82).
     - ``make test-top`` (``retimed_frozen_pairs``,
       ``retimed_spare_estimate``, ``retimed_half_frozen_pair``,
       ``retimed_noseed_freeze``, ``retimed_spare_fallback`` and
       ``retimed_frozen_preamble``, listed for the phase half of the rule,
       and the first also for its unerased clipped samples and its missed
       mark). ``retimed_frozen_preamble`` takes the defect over the
       preamble as clipped samples on beats 17, 25, 33 and 41 alone, with
       the recorded spans off. ``a_drift_schedule``,
       ``a_drift_first_move``, ``a_drift_quit_still``,
       ``a_drift_no_window`` and ``a_drift_freeze_drops`` in the timing
       checker, mutants M084, M085 and M090.
   * - 73
     - Retimed passes that estimated over 8 beats (a 256-symbol preamble
       with ``TR_SWITCH`` 256, or ``TR_SWITCH`` 251 to 303) with
       ``ZPS_EN`` clear, or from the spare, missed the sync mark reported
       ``LOCKED`` or delivered wrong bits unerased at +-300 ppm. With
       ``ZPS_EN`` clear no move was made before the second one, which
       landed after ``TR_SWITCH``, so the first beats after it were
       sampled at the captured phase. The single 8-beat drift doubled the
       noise of each pair's phase in *F* (-60 to +36 where about -20 was
       due on eight draws), and one such pass slipped a symbol.
     - High (data loss and corruption on a retry)
     - The first free pair moves the phase whether or not ``ZPS_EN`` is
       set. An 8-beat estimate is made only when no 16-beat one can move
       the phase by ``TR_SWITCH``, and adds the drifts of two pairs, which
       halves the noise of one 8-beat drift. Only the last pair below
       ``TR_SWITCH`` may use one drift, doubled. No pass of
       ``retimed_short_estimate`` delivers a wrong bit or misses the mark,
       and 26 of 32 lock. The 8-beat estimate is still about 1.4 times as
       noisy as a 16-beat one, and 6 passes miss the phase half of the rule
       (0.100 to 0.227 UI). The noise is that of the two-beat pair phases.
       A least-squares fit over every pair measured by then is no less
       noisy, and in these passes no later pair can be used without
       landing the second move after ``TR_SWITCH``. The drift also carries
       a gain error that grows with the offset, from the preamble's third
       harmonic, which averaging does not remove.
     - ``make test-top`` (``retimed_short_estimate`` and
       ``retimed_noseed_short_preamble``, listed for the phase half of the
       rule), ``a_drift_freq`` and ``a_drift_lead`` in the estimate
       checker.
   * - 74
     - Phase steps of 0.35 to 0.6 UI in a live sector are declared as loss
       of lock tens of beats after the step, and the declaration erased
       only ``ERASE_GUARD`` beats ahead of the first beat it flags, while
       about 71 beats of the sector were still inside the block. The bits
       decided between the step and the declaration reached the decoder
       wrong and unerased (12 to 524 per sector at -100 to +100 ppm, 305 at
       -0.5 UI with status 0x082101).
     - High (data corruption)
     - Fixed for fractional steps. A declaration erases every beat of its
       sector that was at the front-end output in the 65 clocks before it,
       which are the sector's beats still inside the main detector. It
       leaves ``crb_frc`` as a pulse delayed by the equalizer latency, and
       ``crb_vit_erase`` marks its line back to the sector's first beat.
       The few beats in the framing stage are not reached. With the
       threshold rule alone two +0.5 UI steps of ``slip_erased`` and two
       steps inside a timing freeze in ``slip_after_coast`` were declared
       beyond that reach. A rule that also declared once *M* had stayed
       above half of ``FLT_LOL[15:0]`` for 16 armed tracking errors was
       tried on a copy and declared loss of lock after harmless coasts. The
       swing rule of row 56 declared the 0.35 and 0.5 UI steps of
       ``slip_erased`` 26 to 38 beats after the step, and the steps inside
       a freeze about 40 to 48 beats after the last flagged beat, in a
       scratch trace (not a make target), so every one falls within the
       reach. A whole-symbol step is still never declared (row 56).
     - ``make test-top`` (``slip_erased``, ``slip_sweep`` with 0.6 codes of
       noise and ``slip_after_coast``, ``slip_declared``, listed for the
       whole-symbol steps alone, and ``lol_clean_guard`` for clean sectors
       that the swing rule must not declare), ``make test-vit``
       (``lol_declare``), ``a_lol_erase_at_detector`` in the
       fault checker and ``a_lol_erase_back`` in the Viterbi checker.
   * - 75
     - ``crb_frc`` failed its unit budgets after routing (-746.79 ps at WC,
       -372.48 ps at BC) from ``sfe_fullscale`` to ``frc_beat_fault``.
       Since every output settles by the input delay its receiver assumes,
       a path from an input to an output of a unit has no time at all. A
       synthesis of ``crb_frc`` alone found such paths from the front-end
       sideband and measures and ``tr_lol`` to ``frc_beat_fault``, and from
       the sector status of ``crb_sync`` and the buffer commands of
       ``crb_regs`` to the RAM requests and the buffer events.
     - High for sign-off
     - ``crb_frc`` rebuilds the sideband and full-scale flags of a beat
       from what it sends to the front end and judges saturation a clock
       early, and its envelope and baseline compares are trees. The RAM
       address follows the read request, a capture's overflow no longer
       waits for the discard decision, and the RAM write strobe has its own
       copy of that decision. The remaining paths start at flops of
       ``crb_sfe``, ``crb_tr``, ``crb_sync`` and ``crb_regs``, and the SDC
       splits their budgets (see the README, Layout). The beat sideband
       ``sfe_sb``, which selects the equalizer's coefficients ahead of its
       multipliers, is split the same way. ``crb_frc_fault_sva`` checks the
       rebuilt sideband and flags against the front end's, and
       ``crb_frc_sva`` checks the copy of the discard decision.
     - ``make pnr-crb_frc``, ``make pnr-crb_eq``, ``make pnr-crb_sfe``,
       ``make pnr-crb_sync`` and ``make pnr-crb_tr``, with their results in
       the README (Layout). The sender and receiver windows of every
       unit-to-unit net were compared on the SDC in OpenSTA unit by unit, a
       check outside the make targets. ``make test-top``.
   * - 76
     - ``make gls-sector`` on the netlist of ``make synth``, started from
       unknown values, made ``dec_valid``, ``dec_first``, ``dec_last`` and
       ``dec_erasure`` unknown from cycle 128. The path metrics and clean
       flags of ``crb_vit_acs`` had no reset and loaded in every clock, so an
       idle engine took unknown metrics from its unknown branch metrics. The
       RTL restarts them with a select at the first step of a window, but in
       the netlist of engine 0 an unknown metric still passed through that
       select. Engine 0 decides window 0 and every eighth window, and the
       sync search turned its unknown bits into unknown flags.
     - High (release check fails, state relied on its initial value)
     - The metric and clean registers are reset (metrics 0, flags set) and
       load only on a step, so they are known from reset whatever the inputs
       of an idle engine are. The survivors keep no reset. The bit of every
       decided symbol is written at its own step and only copied after that,
       so an unknown survivor bit can stay only past the end of a short
       window, and those bits are never output. The ports and decisions are
       unchanged.
     - ``make gls-sector`` (README, Gate-level simulation).
       ``a_acs_reset_value`` and ``a_acs_hold`` in the engine checker, and
       ``make test-vit``, ``make test-vit-ber`` and ``make test-top`` for
       the unchanged decisions.
   * - 77
     - A retimed pass without a seed lost its sector when saturation runs
       on the preamble merged into one recorded span. With
       ``FLT_SPAN_MERGE`` at reset, lane 3 clipped on beats 17, 25, 33 and
       41 records one span over beats 17 to 42, and with its lead the pass
       froze timing on beats 15 to 42. No pair was free, the estimate ended
       without a value, and tracking started from the captured phase with
       *F* at 0, which at 300 ppm missed the sync mark.
     - High (sector lost on a legal setting)
     - The estimate takes its pair freeze from ``frc_estimate_freeze``, the
       timing freeze that the pass's own fault detectors cause with their
       masks and holdoff, with the span left out. The detectors judge the
       replayed codes again, so only the clipped beats freeze pairs. A span
       beat whose envelope is below the dropout threshold stays frozen,
       because a dropout is raised only on the last of its low beats while
       the span reaches back to the first. The loops and erasures still
       follow ``frc_freeze`` and the span.
     - ``make test-top`` (``retimed_span_preamble``, listed for the phase
       half of the lock rule on one pass of 16, ``retimed_frozen_preamble``,
       ``retimed_noseed_freeze`` and ``retimed_spare_fallback`` for the
       dropout spans), ``a_estimate_freeze``, ``a_estimate_within_freeze``
       and ``a_pair_free`` in ``crb_tr_drift_sva``.
   * - 78
     - A timing step of 0.35 or 0.5 UI either way in the tail of a 40-code
       asperity (300-symbol decay, baseline loop on), 450 to 850 symbols
       after its start and after its fault had cleared. Every asperity beat
       disarmed both rules of loss of lock, and they armed again only after
       64 judged errors at their arming levels. Near half a UI *M* stays
       low and ``tr_lock`` can stay high, so the acquisition limit did not
       declare either, and the bits after the step reached the decoder
       wrong and unerased, some sectors with no loss of lock at all.
     - High (silent data corruption)
     - The asperity disarms the threshold rule alone. The swing rule stays
       armed and skips asperity beats. Its count goes on through the window
       after the last asperity error, in which it does not declare, so a
       step in the tail is declared at the first judged error after the
       window (row 81).
     - ``make test-top`` (``slip_asperity_tail`` and
       ``slip_asperity_tail_peak``, each with four clean asperity sectors
       held to the recovery target, ``asperity_lol_recovery`` and
       ``asperity_lol_recovery_blw_off``), ``a_lol_swing`` and
       ``c_lol_swing_tail`` in the timing checker, mutant M091.
   * - 79
     - Steps of +-0.5 UI at data symbols 1,200 to 2,400 at -100 to
       +100 ppm leave the phase near the Mueller-Muller detector's unstable
       zero, where *M* stays low and only the swing rule sees the wrong
       decisions. With each transition sampled at its peak, the swing there
       is smaller than with each transition midway between two samples and
       hovers around 9/16 *L*, the threshold then used. The run of 16
       errors above it rarely completed, and the threshold rule declared
       far beyond the erasures' reach. In ``make test-top`` on the RTL
       before the fix, 16 of the 28 sectors of ``slip_half_ui_peak``
       delivered 4 to 478 wrong bits unerased.
     - High (silent data corruption)
     - The swing rule declares at 16 *S* > 7 *L*, and its count falls by
       one at each judged error below that instead of restarting (row
       81), so a swing that hovers near the threshold still builds up to
       16. The threshold was chosen from traces of the top-level tests on
       both operating points. The guards on the peak operating point
       (clean sectors, harmless coasts and asperity tails) pass with this
       rule and with the one it replaced.
     - ``make test-top`` (``slip_half_ui`` and ``slip_half_ui_peak``, 28
       sectors each, ``slip_sweep``, and the guards
       ``lol_clean_guard_peak``, ``asperity_recovery_peak`` and
       ``coast_no_false_lol_peak``), ``a_lol_swing`` and
       ``c_lol_swing_dip`` in the timing checker, mutant M092.
   * - 80
     - A 40-code asperity (300-symbol decay, baseline loop on, reset lock
       and fault registers) at data symbols 350 to 770, on both operating
       points. Its tail still held *M* above ``TR_LOCK[15:0]`` with the
       phase right at beat ``FLT_LOL[31:16]`` (256 at reset), so
       ``tr_lock`` was low there and the acquisition limit declared loss
       of lock. The declaration erased the rest of the sector, whose bits
       were all right, and froze the adaptive loops. In ``make test-top``
       on the RTL before the fix, 5 of the 24 sectors of
       ``asperity_spread_recovery`` erased 2,336 to 2,608 bits this way,
       and 6 of the 12 retimed passes of ``asperity_spread_retimed``
       erased 2,200 to 2,240.
     - High (a recoverable sector lost)
     - The acquisition limit at beat ``FLT_LOL[31:16]`` is not applied in
       a sector that has had an asperity beat before that beat. It is applied ``FLT_LOL[31:16]`` beats after the last
       asperity beat as before, so a loop that has not locked again by
       then is still declared. In ``asperity_spread_recovery`` every
       sector delivers every byte right with no loss of lock and no
       erasure, but mid04 (data symbol 496, -184 ppm) strays 0.122 UI
       from its settled phase after the symbol the recovery target
       judges from. Every retimed pass of ``asperity_spread_retimed``
       meets its checks (worst 0.052 UI).
     - ``make test-top`` (``asperity_spread_recovery``, a listed known
       failure for mid04, and ``asperity_spread_retimed``),
       ``a_lol_limit``, ``a_lol_cause`` and ``c_lol_limit_held`` in the
       timing checker, mutant M094.
   * - 81
     - A timing step of 0.35 or 0.5 UI either way 450 to 850 symbols after
       the start of a 40-code asperity (300-symbol decay, baseline loop
       on), on the operating point that samples each transition at its
       peak. For the 56 tracking errors after the last asperity error the
       swing rule needed a run of 44 judged errors above 9/16 *L*, and a
       single error below the threshold restarted the run. The window had
       one length whether the baseline loop was on or off. A step whose
       swing dipped below the threshold now and then was declared after
       the reach of the erasures. In ``make test-top`` on the RTL before
       the fix, 4 of the 16 stepped sectors of ``slip_asperity_tail_peak``
       (steps 453 to 628 symbols after the asperity start) delivered 14 to
       435 wrong bits unerased.
     - High (silent data corruption)
     - The run is replaced by a count *C* from 0 to 16 (interface
       specification, Lock and loss of lock). Each judged error raises it
       by one when 16 *S* > 7 *L* and lowers it by one otherwise, and a
       coast or an error that is not judged sets it to 0. The rule declares
       at a judged error that leaves *C* at 16, except in the window of
       used tracking errors after the last asperity error, which is 50
       errors long with the baseline loop of the pass (``FE_BLW``, or
       ``ALT_FE_BLW`` in a replay pass) on and 96 with it off. *C* moves
       inside the window, so a step in the tail is declared at the first
       judged error after it. The two lengths were chosen from traces of
       the top-level tests on both operating points. With the baseline
       loop off, a step in the first 30 or so errors of the longer window
       is still declared too late for the erasures to reach its first
       bits, and no test puts a step in a tail with the loop off.
     - ``make test-top`` (``slip_asperity_tail`` and
       ``slip_asperity_tail_peak``, 16 stepped sectors each with no wrong
       bit unerased and four clean asperity sectors held to the recovery
       target with no loss of lock, and ``asperity_lol_recovery`` and
       ``asperity_lol_recovery_blw_off`` for clean tails with the loop on
       and off), ``a_lol_swing``, ``c_lol_swing_tail`` and
       ``c_lol_swing_dip`` in the timing checker, mutant M093.
   * - 82
     - A retimed pass without a seed at -300 or +300 ppm whose own
       saturation freezes timing on every pair up to *B* - 1 (lane 3
       clipped on beats 17, 19, ..., 47 with ``TR_SWITCH`` 384, and
       saturation freezing timing alone). The estimate ended without a
       value, no move was made, and tracking started from *F* = 0 at the
       captured phase. In ``make test-top`` on the RTL before the fix, none
       of the ten passes of ``retimed_own_frozen_preamble`` met the lock
       rule, three missed the sync mark, and four delivered 1 to 341 wrong
       bits unerased.
     - High (data loss and corruption on a retry)
     - In part. A pass with no free pair up to its set point (pair *B* - 12,
       or *B* - 9 when its first pair comes after *B* - 12) takes that pair
       and all pairs measured before and after it as free (interface
       specification, Frequency estimate), so its frozen preamble still
       gives a move and an estimate. Every pass of
       ``retimed_own_frozen_preamble`` delivers every byte with no
       wrong bit unerased, but 8 of the 10 miss the phase half of the lock
       rule (0.124 to 0.206 UI), and ``own2_-300`` also decides a preamble
       symbol wrong after ``TR_SWITCH`` and posts loss of lock, which
       erases 3,107 right bits. The clipped code moves the phase of every
       pair by 0.03 to 0.16 UI in the head model. The drift cancels most
       of it, but the one move of the pass takes it whole, and no detector
       error can be used before ``TR_SWITCH``, so the passes start tracking
       up to 0.16 UI off. Measuring a frozen pair from its beat of smaller
       magnitude locked 8 of the 10 on a copy, but it would take the wrong
       beat of a pair that a dropout freezes, and it is not in the design.
     - ``make test-top`` (``retimed_own_frozen_preamble``, a listed known
       failure), ``a_drift_schedule``, ``a_drift_first_move``,
       ``a_drift_second_move`` and ``c_drift_forced`` in the timing
       checker, mutant M095.
   * - 83
     - Timing recovery chooses between the acquisition and the tracking
       detector by the clock. From the clock after beat ``TR_SWITCH`` / 8
       leaves the front end it uses every Mueller-Muller error formed, so
       the tracking errors of the twelve beats below ``TR_SWITCH`` still in
       the detector are used. In a live pass whose saturation freezes
       timing from beat 17 to a beat from 36 to 46 (``TR_SWITCH`` 384), the
       tracking errors of beats 36 to 38 replace the acquisition errors of
       beats 45 to 47 and carry the freeze of their own beats, and
       ``a_timing_released`` and ``a_timing_after_holdoff`` fire.
     - Medium (acquisition loses up to three errors, and errors the
       specification does not allow are used, with every byte right in
       the tests)
     - Open. Choosing the detector by each beat's own index, with a flag
       that follows the beat to the clock of its error, cleared the
       checker, but at the operating point that samples each transition
       at its peak it raised the overshoot of *F* after acquisition, and
       one sector of ``coast_no_false_lol_peak`` then posted a false loss
       of lock. It is not in the design.
     - ``make test-top`` (``live_freeze_acquisition_end`` and the live
       passes of ``retimed_own_frozen_variants``, listed known failures
       for the two checks), ``a_timing_released`` and
       ``a_timing_after_holdoff`` in the loop-freeze checker.
   * - 84
     - The verdict on a listed top-level test looked for a checker error
       and for an unparsed check line with ``grep -q`` at the end of a
       pipe under ``pipefail``. ``grep -q`` quits at its first match, its
       writer can then end on SIGPIPE, and the pipe's failure read as no
       match, so a listed test whose checker fired could be judged a known
       failure. It did so in 3 of 20 runs on one log.
     - High (a checker firing could pass CI unseen)
     - Fixed. Both checks count their matches instead. A bound checker
       that fires is now a check kind of its own (``sva.`` and the
       assertion's name), so a known firing can be listed, and a test
       listed for one runs on past it to its END line.
     - ``dv/tb/top_verdict.sh`` on a 40,000-line log with an error line
       (judged a known failure in 20 of 20 runs before the fix, a checker
       error after it), ``make test-top``.
   * - 85
     - ``make pnr`` did not lay out every unit. It left out the equalizer
       (run alone by hand), the reset synchronizer and ``crb_fdts``, whose
       lane and context offset were laid out alone as parts. Their paths
       from port to port got only 786 ps between the port delays, where in
       ``crb_fdts`` they run between registers, and they failed setup by
       -358.54 and -591.12 ps, so ``make pnr`` failed. Laid out whole at
       three lanes, ``crb_fdts`` met setup after placement but its detailed
       route ran out of the 24 GiB of the layout machine.
     - High for sign-off (the flow the requirements ask for did not pass)
     - ``make pnr`` lays out every unit that ``crb_rdc`` instantiates and
       checks its list against the top before it starts. ``crb_fdts`` is
       laid out whole, at two lanes (it now elaborates there), and the
       port budget of its parts is gone from the SDC. The context offsets
       form four sums per plane and negate them instead of forming eight
       three-term sums, which takes about 10,000 cells off the unit at
       three lanes. The job count and cores come from the machine's core
       count and memory, and the two units that need most of it run alone.
     - ``make pnr`` (README, Layout). The new offsets were checked against
       the old ones by ABC's ``cec`` over all 960 input bits and on 20,000
       random and near-limit vectors when they were changed, and by ``make
       test-fdts``, ``make formal-fdts`` and ``make test-top``.
   * - 86
     - The layout report check could pass a layout that misses. It read
       only the ``clk`` and ``asynchronous`` groups, took a slack of
       -0.00 marked VIOLATED as met, never checked that every port has a
       minimum and a maximum delay, that the clock is 3,125 ps, that no
       endpoint is unconstrained or that no exception was added, saw a
       net with only part of its route as routed, and could read reports
       of an earlier run or another SDC.
     - High (a miss could pass ``make pnr``)
     - The layout hook now writes the timed clocks, the delays of every
       port, every exception, ``check_setup`` and the parasitic annotation,
       each report with the design's name and an end marker.
       ``tools/pnr_report.py`` fails on any of the faults above, on a DRC
       count that its three sources do not agree on, on a report older than
       the stage before it and on a run whose SDC differs from the tree's.
     - ``make pnr``. Each new check was shown to fail on a hand-edited copy
       of a ``crb_sync`` run (32 cases), which is not kept as a test
       because tests of the build scripts are out of scope.
