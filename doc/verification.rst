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

The checker of the fault detectors keeps its own account of the freeze
masks and the holdoff and compares the loop freeze with it in every clock.
It also checks that the thermal-asperity mode comes only with an asperity
fault, that every flagged beat has an erasing fault or a replay span, that
at most four defect spans are recorded, each with its first beat not after
its last and after the span before, and that every sector's fault status is
posted exactly once.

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

The top-level tests are ``random_sectors``, ``back_to_back``,
``late_start``, ``sync_tolerance``, ``sync_miss``, ``short_sector``,
``full_scale``, ``table_write_gate_high``, ``commit_with_gate_rise``,
``reset_mid_sector``, ``apb_first_cycle``, ``pslverr``, ``fdts_clean``,
``tags``, ``fir_taps``, ``fe_gain_offset`` and ``saturation_fault``.
``fir_taps`` and ``fe_gain_offset`` run some sectors
at an SNR where the model predicts wrong decisions, because noiseless
decisions hide an arithmetic error of a few LSBs in the front end or the
equalizer. Each compares every decoder beat with the model and reads the
sector status, counters and interrupt status over APB. ``saturation_fault``
checks that long runs of full-scale codes set the saturation kind of the
sector status. ``stale_tag`` covers the replay buffer, which is not built
yet, and is a known failure.

Open test plan
--------------

These tests belong to features that are not built yet:

- replay: stale-tag rejection, LOCK during capture, RELEASE and REPLAY while
  a replay is pending or running, CANCEL, overflow with an accepted REPLAY,
  pre-emption mid-pass and during the pad, the live sector at the minimum gap
  after a replay, COMMIT and a pending replay at drained, more than 256 live
  sectors with the buffer locked, a fault in the last beats of a sector with
  the next one at the gap, reset in mid-capture and mid-replay;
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
