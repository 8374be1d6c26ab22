# Cranesbill-RDC

Cranesbill-RDC is the read-channel data path of a disk-drive controller. It
takes eight 6-bit ADC samples per 320 MHz clock (2.56 GS/s) and hands NRZ
bits, a valid strobe and per-bit erasure flags to an LDPC decoder. It is
written in Verilog-2005 with SystemVerilog testbenches and bound SVA
checkers, and targets ASAP7 at 320 MHz.

```
 adc_data[47:0] ──► crb_frc ──► crb_sfe ──► crb_eq ──┬──► crb_vit ──► crb_sync ──► dec_* (decoder stream)
 read_gate ───────►  (sectors,    (gain,      (10-tap  │    (8-state     (sync mark,
                      gap, tags,   offset,     FIR,    │     Viterbi,     framing)
                      faults,      AGC,        LMS)    │     windows)
                      replay buf)  baseline)           │
                        │  ▲   ▲                       ▼
                        │  │   └── crb_itp        crb_fdts (tentative decisions,
                        │  │      (replay          ideal, error) ──► loops
                        │  │       interpolator)       │
                        │  └── crb_ram_sp              │
                        │      (replay buffer)         │
                        ▼                              │
                     crb_tr ◄──────────────────────────┘
                        ├──► phase_word[6:0] (live)
                        └──► replay phase to crb_itp (retimed pass)
 APB4 ◄──► crb_regs (shadow and active settings, status, irq) ──► every unit
```

## Features

- Sample front end with offset, digital gain, rounding and saturation,
  full-scale flags and envelope and baseline measures, a decision-directed
  gain loop and a baseline-wander loop with a fast feed-forward estimate for
  thermal asperities. Replayed samples enter with two fraction bits.
- 10-tap eight-lane FIR equalizer with sign-error LMS adaptation toward the
  target, a per-tap adapt mask and a per-sector choice between the table and
  the last adapted coefficients. The gain, baseline and LMS loops start at a
  programmed symbol of the sector (`ADAPT_START`), and every loop freezes on
  the errors of flagged beats at its own pipeline stage.
- Depth-2 signal-space FDTS/DF tentative detector built from the reference
  documents' construction: trit-weighted planes over shared multiplies, an
  AND/OR mapper and the in-clock lookahead over prior decisions. Tables are
  derived with SciPy's linear programming and loaded over APB.
- Timing recovery with zero-phase start (preamble DFT and a pipelined
  CORDIC), a data-aided acquisition detector, Mueller-Muller tracking, a
  second-order loop, lock and loss-of-lock detection and a slew-limited phase
  word.
- 8-state radix-4 Viterbi detector over overlapping windows (32 + 64 + 32
  symbols) in eight engines, with clipped branch metrics, modulo path
  metrics, a branch-enable mask and per-bit erasures with a guard.
- Sync-mark search with a programmable pattern, length and tolerance in a
  window, realignment, first and last flags, sync miss and short sectors.
- Fault detection (saturation, thermal asperity, dropout, loss of lock) with
  per-fault loop freeze, release holdoff and erasures, and up to four
  recorded defect spans per sector.
- One-sector replay buffer in four ASAP7 RAM macros with tagged LOCK,
  REPLAY, RELEASE and CANCEL commands, auto-lock and auto-retry, pre-emption
  by a live read gate, and replay passes with the alternate settings. A pass
  runs held (bit-exact with the live pass after its first beat) or retimed,
  where the timing loop steers the eight-lane polyphase interpolator
  `crb_itp` over the buffered codes. A retimed pass starts from the live
  sector's frequency seed, or without one estimates the frequency from a
  history of every preamble pair, over 16 beats, or from two 8-beat drifts
  on a short preamble.
- APB4 registers with shadow and active copies committed between sectors,
  per-sector status, counters and interrupts. The C header is
  `sw/crb_regs.h`.

## Status

Release 1.0 is not declared. Twenty-four top-level tests are listed known
failures, each for the check kinds it fails (`TOP_KNOWN_FAIL` in
`dv/tb/top.mk` and the test fragments, judged by `dv/tb/top_verdict.sh`),
and any other failure of a listed test fails the run. A bound checker that
fires is a check kind of its own (`sva.` and the assertion's name). Six
of them deliver wrong bits without erasure:

- timing steps of a whole symbol, which no rule of loss of lock sees
  (`slip_declared`);
- retimed passes whose samples are clipped on every eighth beat through
  the whole sector, where saturation does not erase with the test's fault
  mask (`retimed_frozen_pairs`, which also loses one sector to a missed
  sync mark);
- retimed passes without a seed whose own saturation freezes every
  preamble pair in patterns other than that of
  `retimed_own_frozen_preamble`, two of which lose lock
  (`retimed_own_frozen_variants`);
- steps in an asperity's tail declared beyond the reach of the erasures,
  in two sectors of 50 with the baseline loop on and in every one of 8
  with it off (`asperity_tail_step`, `asperity_tail_step_blw_off`);
- the retimed passes whose own saturation freezes every preamble pair at
  the operating point that samples each transition at its peak, with
  lane 3 at +31 on beats 17 to 47, where three of 32 passes deliver 1 to
  111 wrong bits unerased and four lose lock (`retimed_own_frozen_peak`).

Five more post a false loss of lock in a retimed pass and erase right bits
(`retimed_noseed_ppm`, `retimed_noseed_sweep`, `retimed_noseed_freeze`,
`retimed_own_frozen_preamble` and `retimed_late_pairs_free`, whose passes
also mostly miss the phase half of the lock rule), and `asperity_lock_spread`
posts a false loss of lock after the asperity tail in four live sectors of
55 and erases their right bits from the judged symbol on. In live passes whose saturation freezes timing up to
near `TR_SWITCH`, the loop takes tracking errors of beats below
`TR_SWITCH`, which the specification does not allow, and the loop-freeze
checker fires (`live_freeze_acquisition_end`, `live_freeze_end_peak`, and
the live passes of `retimed_own_frozen_variants` and
`retimed_late_pairs_free`), with every byte right. One misses the loop half of the recovery target after a
thermal asperity in one sector of 24, with every bit right
(`asperity_spread_recovery`). Nine miss only the phase half of the lock
rule in retimed passes. Fresh draws from a probe run by hand show the same
two faults of the swing rule after an asperity at other rates (see Known
issues). A full `make pnr` has
not passed on this tree, because five units were not laid out again after
the report check gained its new checks, `crb_vit` is laid out at one
engine and `crb_fdts` at two lanes, and the assembled timing, run on the
earlier tree, took the Viterbi and the tentative detectors as synthesized,
with no wire between units (see Layout).

## Running

The test command is

```
make ci
```

which runs `make lint` (Verilator and slang on both file lists), `make test`
(model, unit and top-level tests with the measured targets), `make coverage`
(line, branch and cover-point coverage of those tests), `make elab`
(Yosys reads the whole design and rejects latches, combinational loops and
undriven or multiply driven nets), `make formal` (SymbiYosys proofs) and
`make mutants` (the listed units' planted faults, each on a copy). After
lint, the inputs that several targets share (the top-level model and
stimulus, the unit models and case lists) are made once, and then every
test target, coverage, elaboration, the two proofs and the mutants run in a
pool of `JOBS` slots (one per core), longest first. Verilator's C++ is
compiled through ccache when it is installed. `.ci/run` installs ccache and
SciPy and runs `make ci`. A single top-level test runs with `make
test-top-<name>`.

These targets run outside `make ci` and need OpenROAD-flow-scripts in
`$FLOW_HOME`:

- `make synth` synthesizes the whole design on ASAP7 and times it at the
  slow corner before placement.
- `make pnr` lays out every unit that `crb_rdc` instantiates with the
  stock flow from `syn/config.mk` and `syn/crb_rdc.sdc`, and fails unless
  every unit passes (see Layout). `make pnr-<unit>` lays out one unit and
  `make pnr-plan` prints the schedule without running it.
- `make gls-reset` and `make gls-sector` simulate the netlist of `make
  synth` (same `BUILD`, or `GLS_NETLIST`) in Icarus Verilog with the ASAP7
  cell models.
- `make formal-replay-induct` tries the replay request and data properties
  by induction, with a 30-minute limit.
- `make sta-assembled` times the synthesized top with the routed units of
  `make pnr` (`PNR_WORK`) in their place (see Layout).

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, file lists `crb_rdc.f` (simulation) and `crb_rdc_syn.f` (synthesis, ASAP7 RAM macros), and the RAM bank in `rtl/sim/` (behavioral) and `rtl/asap7/` (macros) |
| `rtl/include/` | `crb_defs.vh` (widths, sideband, latencies), `crb_regmap.vh` (register map), `crb_fdts_defaults.vh` and `crb_itp_coef.vh` (generated tables) |
| `dv/model/` | Python reference models (main path, fault detectors, replay interpolator, head channel), FDTS table derivation, brute-force FDTS, floating-point Viterbi, interpolator coefficient generator |
| `dv/unit/` | unit testbenches of `crb_fdts`, `crb_vit` and `crb_itp` |
| `dv/tb/` | top-level testbench with the closed-loop head model |
| `dv/sva/` | bound SVA checkers |
| `dv/formal/` | SymbiYosys proofs of the FDTS lane and the replay controller |
| `dv/mutants/` | mutant table (deliberate test bugs applied to copies) |
| `dv/gls/` | gate-level testbench, its stimulus generator and a testbench model of the RAM macro |
| `dv/cov/` | coverage make fragment, report script, exclusions and the coverage-off file |
| `dv/lint/` | Verilator waivers and slang arguments |
| `doc/` | `interface.rst` (ports, registers, behaviour), `architecture.rst`, `design_review.rst`, `verification.rst` |
| `sw/` | C register header |
| `syn/` | flow config for synthesis and layout, SDC, timing script and make fragments |
| `tools/` | mutant draw and run scripts, synthesis and layout report readers, assembled timing netlist and report reader |

## Measured results

| Result | Target | Measured | Make target |
|---|---|---|---|
| Viterbi SNR at BER 1e-4, {32, 13, -3, 0} | within 0.5 dB of a floating-point Viterbi | 11.43 dB against 11.43 dB (gap 0.00 dB) | `make test-vit-ber` |
| Viterbi SNR at BER 1e-4, {24, 24, -24, -24} | within 0.5 dB of a floating-point Viterbi | 12.48 dB against 12.51 dB (gap -0.03 dB) | `make test-vit-ber` |
| FDTS against brute-force FDTS on unique samples | no mismatch | 0 mismatches on {32, 13, -3, 0}, on {16, 32, 16, 0} with the run-length code and on 24 random targets (12 of 3 taps, 12 of 4 taps), at least 20,000 samples each | `make test-fdts` |
| FDTS lane against nearest-neighbor search, 4-bit inputs, every context | proof | proved (SymbiYosys, k-induction) for {10, 4, -1}, {3, 6, 3} with the code and the random targets {2, 0, 3}, {9, 5, -4}, {4, 4, 4, 3} and {7, 4, 3, 2}, and at 6-bit inputs for the reset table {32, 13, -3, 0} | `make formal` |
| Delaunay pairs for {1.0, 0.4, -0.1} | the documents' nine pairs | reproduced | `make test-fdts-model` |
| {1, 2, 1} truncated squared distance | 5 at depth 1, 6 at depth 3 with the code, 2 without | 5, 6 and 2 | `make test-fdts-model` |
| Timing lock within 256 preamble symbols from +-0.5 UI at +-200 ppm (5 seeds each, 20 sectors) | every sector locked: phase within +-0.1 UI of its settled value from symbol 256 on, tentative preamble decisions right from symbol 256 | 20 of 20 locked, worst excursion after symbol 256 0.072 UI, latest first correct symbol 143 | `make test-top-lock_target` |
| Timing lock over start phases -0.5 to +0.5 UI in steps of 0.01 UI at +200 and -200 ppm (202 sectors, own noise seed and data each) | every sector locked by the same rule | 202 of 202 locked, worst excursion after symbol 256 0.077 UI, latest first correct symbol 145 | `make test-lock-many` |
| Recovery after a thermal asperity under the specification's conditions (Recovery target): 32 sectors at -21 ppm from start phases within +-0.5 UI, 40-code asperities decaying over 300 symbols at data symbols 1,000 to 1,150, 0.6 codes RMS of noise, baseline loop on, every fault, lock and timing register at its reset value | tentative and main decisions error-free and loop states within their locked tolerances from 64 symbols after the asperity ends | 32 of 32: no tentative error, no decoder bit wrong or erased, and the sampling phase within 0.1 UI of its settled value from 64 symbols on. The gain, baseline and LMS states are not measured | `make test-top-asperity_lol_recovery` |
| The same with the baseline loop off, 48- and 64-code asperities decaying over 500 symbols, 0.6 codes RMS of noise (12 sectors) | as above | 12 of 12 | `make test-top-asperity_lol_recovery_blw_off` |
| The recovery target with the asperity at data symbols 350 to 770 (one draw from each 17.5-symbol slice), -200 to +200 ppm, start phases within +-0.5 UI, 12 sectors at each operating point (transitions midway between samples, and sampled at their peak) | as above, no loss of lock, every byte | every bit right with no loss of lock and no erasure in all 24, no tentative error from the judged symbol, 23 of 24 recovered (worst excursion 0.073 UI). One sector (data symbol 496, -184 ppm) strays 0.122 UI from its settled phase after the judged symbol, a listed known failure | `make test-top-asperity_spread_recovery` |
| Retimed passes of captures with the same asperity at data symbols 762 to 770, 735 and 516 (-40 to -196 ppm), six at each operating point | the recovery target on the pass, no loss of lock, every byte | 12 of 12 locked (worst excursion 0.052 UI), every byte right, no loss of lock and no erasure | `make test-top-asperity_spread_retimed` |
| The recovery target at start phase 0, each sector after its own register setup: 15 sectors with the asperity at data symbols 380 to 920 and 40 with one start from each 63.75-symbol slice of data symbols 150 to 2,700, -200 to +200 ppm, start phases within +-0.5 UI | as above, no loss of lock, every byte | 51 of 55 with every bit right and no erasure or loss of lock, including all 40 spread sectors (worst excursion 0.092 UI). Four of the 15 post loss of lock and erase the rest of the sector (2,080 to 2,456 right bits), one of them also 0.128 UI off with 4 tentative errors, a listed known failure | `make test-top-asperity_lock_spread` |
| Recovery with the loss-of-lock detector off (`FLT_LOL` = 0xFFFFFFFF) and `FLT_TA` at 200/100: 48- and 64-code asperities decaying over 500 symbols at data symbols 100, 800 and 1,500 | as above | 6 of 6 (worst excursion 0.038 UI), decoder bits right from 66 symbols on | `make test-top-fault_recovery` |
| Clean 4,096-byte sectors with every fault register at its reset value (2 sectors) | no fault, lock, the written data | no fault, both locked, data delivered | `make test-top-loop_reset_faults` |
| Equalizer delay over 4,864-byte sectors at +200 and -200 ppm from start phases of +-0.25 and +-0.5 UI, reset adapt mask 0x3F7, `EQ_LMS` 0x18 | coefficient centroid within 0.25 tap of the table's, sampling phase within 0.1 UI of its settled value from symbol 256 on, error-free data | centroid within 0.021 tap, worst phase excursion 0.077 UI, no data error | `make test-top-eq_delay_long` |
| Retimed replay lock, captures at -0.5, -0.25, 0, +0.25 and +0.5 UI, 200 ppm | lock by symbol 256 (review row 16) | 5 of 5 replays locked by both halves of the rule (worst phase excursion 0.048 UI from symbol 256, no preamble decision error) and the written data delivered | `make test-top-retimed_lock` |
| Retimed replays at +1,000 and -1,000 ppm with a defect near the end | data and framing as specified, freeze and erasures from the lead ahead of the defect (review row 19) | 0 unerased wrong bits in both, 544 and 536 erased bits within the recorded span with lead and guard | `make test-top-retimed_ppm` |
| Retimed replays of 4,864-byte sectors at +1,000 and -1,000 ppm, the live word turning at -500 and +500 ppm, 112-symbol pad | every byte delivered, no raw-buffer overrun (the specification's slip bound is 81.2 samples against 90 of headroom) | every byte delivered, 0 wrong bits, 0 erased bits, the headroom checker quiet | `make test-top-retimed_slip_limit` |
| Retimed replays with only the live pad (24 symbols), 2,048-byte sectors at -1,000 and +1,000 ppm, the live loop off | every byte delivered | every byte at both offsets, 0 wrong and 0 erased bits (at -1,000 ppm the last symbols come from the capture tail) | `make test-top-retimed_slip_short_pad` |
| Retimed replays without a seed, 2,048-byte sectors, the live loop off, at -1,000, -500, 0, +500 and +1,000 ppm (23 passes, several start phases and noise seeds) | lock from symbol `TR_SWITCH` on and every byte a live pass at 0 ppm delivers | no unerased wrong bit in any pass, 21 of 23 locked by both halves (worst 0.113 UI). One posts loss of lock and erases 15,539 right bits, a listed known failure | `make test-top-retimed_noseed_ppm` |
| The same checks on 24 more passes, 1,024-byte sectors at +-500 and +-1,000 ppm with seeds of their own | as above | 20 of 24 locked, 4 stray up to 0.114 UI, one of them with loss of lock (1,251 right bits erased), a listed known failure | `make test-top-retimed_noseed_sweep` |
| The same with `ZPS_EN` = 0, at -1,000 and +1,000 ppm (6 passes) | as above | 6 of 6 locked by both halves (worst excursion 0.099 UI), no preamble decision error, every byte | `make test-top-retimed_noseed_zps_off` |
| Retimed passes without a seed on the shortest preambles that let them estimate over 8 beats (6 passes) and over 16 beats (6 passes, 376 and 400 symbols), and two passes on a 256-symbol preamble | every byte, lock | the twelve short passes deliver every byte and lock. On the 256-symbol preamble both passes deliver every bit, the 0 ppm pass locks and the +1,000 ppm pass misses the phase half of the rule (0.260 UI at symbol 255), a listed known failure | `make test-top-retimed_noseed_short_preamble` |
| Retimed passes without a seed with a timing freeze on measured pairs (5 passes at 0 and +500 ppm) | every byte, lock | no unerased wrong bit, 4 of 5 locked. In the +500 ppm pass the span over the dropout lets the estimate complete only at pair *b* + 29, so the second move lands after `TR_SWITCH`. That pass strays 0.112 UI and posts a late loss of lock that erases 395 right bits, a listed known failure | `make test-top-retimed_noseed_freeze` |
| Retimed passes without a seed whose pair 16 after the first is frozen (6 passes at 0, +200 and -200 ppm, frozen by the span and by the pass's own fault) | every byte, lock | every byte and no preamble decision error from `TR_SWITCH` on, 5 of 6 locked. The -200 ppm pass frozen by its own fault misses the phase half (0.100 UI), a listed known failure | `make test-top-retimed_spare_fallback` |
| Retimed passes without a seed that end before, between or inside their pairs, and one cut by a live gate between them | lock state as specified, rerun locks | as specified, the complete pass and the rerun locked (worst 0.019 UI) | `make test-top-retimed_noseed_ends_early` |
| Retimed passes of seeded captures at +-1,000 ppm (3 passes) | lock from symbol `TR_SWITCH` on | every byte delivered, but 0 of 3 locked by the phase half (up to 0.153 UI), a listed known failure | `make test-top-retimed_seed_kept` |
| Retimed passes without a seed of captures at +1,000 and -1,000 ppm, each followed at the minimum gap by the next sector, judged against that sector's decisions | lock from symbol `TR_SWITCH` on, every byte | every byte, the +1,000 ppm pass locked (worst 0.069 UI), the -1,000 ppm pass 0.129 UI from its settled phase at symbol 559, a listed known failure | `make test-top-retimed_noseed_next` |
| Retimed passes without a seed whose pairs a full-scale lane-3 sample freezes on every eighth beat from beat 17, at -300 and +300 ppm (8 passes, saturation freezing timing without erasure) | every byte right, lock | 7 of 8 deliver every byte with 43 to 61 wrong bits unerased at the clipped samples, one misses the sync mark, 7 of 8 locked (0.138 UI), a listed known failure | `make test-top-retimed_frozen_pairs` |
| Retimed passes without a seed that estimate over 8 beats: a 256-symbol preamble with `TR_SWITCH` 256, and `TR_SWITCH` 253 and 303 at -300 ppm and 251 at +300 ppm (32 passes) | every byte right, lock | every byte right in all 32, 26 locked, 6 miss the phase half (0.100 to 0.227 UI), a listed known failure | `make test-top-retimed_short_estimate` |
| Retimed passes without a seed with a full-scale lane-3 sample on beats 33 and 34 at +300 ppm (16 passes) | every byte right, lock | every byte right, 15 of 16 locked (0.102 UI), a listed known failure | `make test-top-retimed_spare_estimate` |
| Retimed passes without a seed with a full-scale sample on beat 17 or 18 alone at +-300 ppm (8 passes) | every byte right, lock | every byte right, 6 of 8 locked (0.123 and 0.129 UI), a listed known failure | `make test-top-retimed_half_frozen_pair` |
| Retimed passes without a seed whose preamble pairs a full-scale lane-3 sample freezes on beats 17, 25, 33 and 41, before `TR_SWITCH` 0x180, at -300 and +300 ppm (16 passes) | every byte right, lock | every byte right with no erasure, 14 of 16 locked (worst 0.108 UI), a listed known failure | `make test-top-retimed_frozen_preamble` |
| The same clipping with `ALT_SPAN` and `FLT_SPAN_MERGE` at reset, so that one recorded span covers beats 17 to 42 (16 passes) | every byte right, lock | every byte right with no erasure of data, 15 of 16 locked (worst 0.112 UI), a listed known failure | `make test-top-retimed_span_preamble` |
| Retimed passes without a seed whose own saturation freezes every preamble pair (lane 3 at +31 on beats 17 to 47, odd beats), at -300 and +300 ppm on both operating points (10 passes) | every byte right, lock | every byte right in all 10 with no wrong bit unerased, 2 of 10 locked, the others 0.124 to 0.206 UI off, and one posts loss of lock and erases 3,107 right bits, a listed known failure | `make test-top-retimed_own_frozen_preamble` |
| Retimed passes without a seed whose own saturation freezes every preamble pair in other patterns (the negative rail on another lane, every beat, two lanes, from beat 16, to beat 46, with a count of two, in four-beat windows and with `FLT_HOLDOFF` 7), at -300 and +300 ppm on both operating points (14 passes), each after a live pass of its pattern at 0 ppm | every byte right, lock, the loop-freeze checker quiet | every live pass delivers every byte. Of the retimed passes 4 lock, 8 deliver every byte 0.105 to 0.262 UI off, and 2 lose lock (0.305 and 0.330 UI) and deliver 55 and 40 wrong bits unerased. The live passes whose saturation ends on beat 46 fire the loop-freeze checker. A listed known failure | `make test-top-retimed_own_frozen_variants` |
| Live passes at 0 ppm whose saturation freezes timing from beat 17 to a beat from 34 to 48, `TR_SWITCH` 384, two start phases each (16 passes) | every byte, lock, the loop-freeze checker quiet | every byte right and unerased, every pass locked, but `a_timing_released` fires 28 times and `a_timing_after_holdoff` 4 times in the passes whose freeze ends on beats 36 to 46, a listed known failure | `make test-top-live_freeze_acquisition_end` |
| Retimed passes without a seed at the operating point that samples each transition at its peak, lane 3 at +31 on beats 17 to 47 (odd beats) so that saturation freezes every preamble pair, 8 draws of a live pass at 0 ppm and four passes at -300 and +300 ppm (32 passes) | every byte right, lock | every live and retimed pass delivers 512 bytes. 8 of 32 retimed passes lock and each draw has 1 to 4 failing passes. Four post loss of lock and erase 3,107 bits, two of them with 10 and 111 wrong bits unerased, one more delivers 1 wrong bit unerased, and the others are 0.102 to 0.338 UI off. A listed known failure | `make test-top-retimed_own_frozen_peak` |
| The same with lane 3 at +31 on beats 17 to 35 only, so that pairs 38 to 47 are free (32 passes) | every byte right, lock, the loop-freeze checker quiet | every pass delivers 512 bytes with no wrong bit unerased, but 8 of 32 retimed passes lock, two post loss of lock and erase 3,107 right bits, and the others are 0.135 to 0.389 UI off. `a_timing_released` fires once in each live pass. A listed known failure | `make test-top-retimed_late_pairs_free` |
| Live passes at 0 ppm at the peak-sampled point whose saturation freezes timing from beat 17 to beat 36, 38, ..., 46, `TR_SWITCH` 384 (48 passes) | every byte, lock, the loop-freeze checker quiet | every byte right and unerased, every pass locked, but the loop-freeze checker fires in all 48 (`a_timing_released` 112 times, `a_timing_after_holdoff` 16 times), a listed known failure | `make test-top-live_freeze_end_peak` |
| Timing slips in live sectors: steps of 0.25 to 1.0 UI either way and one-symbol ramps | no wrong bit unerased | steps of 0.25 to 0.6 UI and the ramps leave none, and whole-symbol steps are never declared (1,257 and 1,267 wrong bits), a listed known failure | `make test-top-slip_declared` |
| A 0.5 UI step either way inside a 30-beat dropout or overdrive that freezes timing, and the faults alone (6 sectors) | no wrong bit unerased | none in any sector, and no loss of lock for the faults alone | `make test-top-slip_after_coast` |
| Timing slips of +0.35, -0.35, +0.5 and -0.5 UI at data symbols 1,200 to 2,400, live sectors at -100 to +100 ppm (16 sectors) | no wrong bit unerased, no erasure more than a declaration's reach ahead of the step | none in any sector, no erasure out of bounds | `make test-top-slip_erased` |
| The same steps with 0.6 codes of noise, independent draws (16 sectors) | loss of lock declared, no wrong bit unerased | every step declared, no wrong bit unerased in any sector | `make test-top-slip_sweep` |
| Steps of +0.5 and -0.5 UI at data symbols 1,200 to 2,400, live sectors at -100 to +100 ppm, 0.6 codes of noise (28 sectors) | loss of lock declared, no wrong bit unerased | every step declared, no wrong bit unerased in any sector | `make test-top-slip_half_ui` |
| The same 28 steps with each transition sampled at its peak (table at -0.5 UI, `TR_ZPS_TARGET` 0) | as above | every step declared, no wrong bit unerased in any sector | `make test-top-slip_half_ui_peak` |
| Steps of +-0.35 and +-0.5 UI 450 to 850 symbols after the start of a 40-code asperity (300-symbol decay) at data symbols 1,000 to 1,150, baseline loop on, -100 to +100 ppm (16 sectors), and 4 sectors with the asperity alone | no wrong bit unerased; the asperity alone meets the recovery target with no loss of lock | no wrong bit unerased in any of the 20 sectors, and the 4 clean sectors recover with no tentative error and no loss of lock (worst excursion 0.037 UI) | `make test-top-slip_asperity_tail` |
| The same 20 sectors with each transition sampled at its peak | as above | no wrong bit unerased in any of the 20, and the 4 clean sectors recover with no loss of lock (worst excursion 0.031 UI) | `make test-top-slip_asperity_tail_peak` |
| Steps of +-0.35 and +-0.5 UI 450 to 850 symbols after the asperity start as in `slip_asperity_tail`, each sector after its own register setup (50 sectors), and 2 sectors with the asperity alone | as above | 48 of 50 with no wrong bit unerased. A +0.35 UI step 482 symbols and a +0.5 UI step 464 symbols after the asperity start deliver 3 wrong bits unerased each, a listed known failure. The 2 clean sectors recover with no loss of lock (worst excursion 0.016 UI) | `make test-top-asperity_tail_step` |
| The same with the baseline loop off and the step 600 to 720 symbols after the asperity start (8 sectors, two of each step), and 2 sectors with the asperity alone | as above | every one of the 8 step sectors delivers 63 to 101 wrong bits unerased, a listed known failure. The 2 clean sectors recover with no loss of lock (worst excursion 0.018 UI) | `make test-top-asperity_tail_step_blw_off` |
| Asperities of the recovery target with each transition sampled at its peak (16 sectors) | the recovery target, no loss of lock | 16 of 16 recovered (worst excursion 0.047 UI), no bit wrong or erased | `make test-top-asperity_recovery_peak` |
| Clean live sectors at -200 to +200 ppm from start phases within 0.5 UI, 12 at 0.6 and 4 at 1.0 codes of noise, loss-of-lock detection at reset | no loss of lock, no erasure, every bit right | 16 of 16, and the 12 at 0.6 codes meet the lock rule (worst excursion 0.075 UI) | `make test-top-lol_clean_guard` |
| The same 16 sectors with each transition sampled at its peak | as above | 16 of 16, the 12 at 0.6 codes locked (worst excursion 0.062 UI) | `make test-top-lol_clean_guard_peak` |
| Harmless coasts at the reset loss-of-lock settings: dropouts and overdrives of 30 to 400 beats in armed live sectors at +200 and -200 ppm and with every loop closed, and two retimed replays of 400-beat overdrives (35 sectors) | no loss of lock, every unerased bit right, erasures only around flagged beats | no loss of lock in any sector, every unerased bit right, erasures within the guard of flagged beats and within the recorded span in the replays | `make test-top-coast_no_false_lol` |
| The same coasts with each transition sampled at its peak (35 sectors) | as above | as above | `make test-top-coast_no_false_lol_peak` |
| Live zero-phase start with `LOOP_EN` = 0 after a sector that left the word at 0x56 | the preamble at `TR_ZPS_TARGET`, the sector decoded | `RB_PHASE` 3 in the window 2 to 3 after the word 0x56, 0 in the window 127 to 0 after the word 0, all five sectors decoded and locked | `make test-top-live_zps_loop_off` |
| Read gate around each reset: first high in clock 1, 2 or 3 after the release, or high through it, while idle, in a live sector and in a replay pass | the sectors that the specification starts, an APB read in the first clock | 16 sectors as the model gives, every first-clock read right | `make test-top-reset_gate_edge` |
| Retimed replays with the live pad, 3,000 and 3,600 bytes at -1,000 ppm (forward slips of 24.6 and 29.4 samples) and at +1,000 ppm | every byte delivered | every byte, no erasure | `make test-top-tail_retimed_ppm` |
| One span per asperity: 40 model draws of a 64-code asperity at the reset settings | one span each | 40 of 40 with one span, the model's span in every case. The reset merge distance (40 beats) is the smallest that merges these 40 (the note at the head of the test's stimulus) | `make test-top-spans_asperity` |
| Lost-lock sector recovered by one retimed replay (+200 ppm, +-0.5 UI, an 800-symbol defect at data symbols 600, 1,400 and 2,100, five seeds each) | the live pass loses lock and delivers wrong bits. The replay's bits equal the written bits outside erasures, and its erasures lie within the recorded spans with lead and guard | 15 of 15 recovered. Every live pass lost lock (58 to 829 wrong bits away from the defect, erased to the end of the sector). Every automatic-mode replay ran retimed with 0 unerased wrong bits and 928 to 944 erased bits, all within the bound | `make test-top-retimed_lost_lock` |
| LMS measure (table within 16 LSB of least squares, `EQ_LMS` = 0x18) | mean squared error of the adapted coefficients over the last 8,192 symbols at most 1.2 times that of the least-squares coefficients | 11.385 against a limit of 13.152 (least squares 10.960, start table 14.797) | `make test-top-loop_lms` |
| Gain measure from `FE_GAIN` 512 and 128 | `RB_GAIN` within 4 % of the least-squares gain | 257 and 254 against 254 | `make test-top-loop_gain` |
| Baseline measure, high-pass at 1/2,000 of the symbol rate | RMS of the 2,048-symbol error means from symbol 4,096 at most 0.4 | 0.211 (0.733 in the model without the loop) | `make test-top-loop_baseline` |
| Replay controller neither loses nor duplicates a sector | proof | proved to depth 30 from reset (bounded, 10-beat buffer, `CAPT_TAIL` held at 0), with a cover task reaching a complete pass, a pre-emption and its rerun, an overflow, a discarded capture and a capture taken after it waited | `make formal-replay` |
| A replay pass that starts posts its status by *c* + 3 + *N* + *X* + *Q* | proof | proved by induction (abc pdr) at the 10-beat buffer from seven progress lemmas, and checked at full size in every top-level test | `make formal-replay` |
| Replay interpolator against its model | bit-exact | 0 errors over 78,491 beats in 320 passes (every phase, slips both ways, spans, aborts, and the de-rotation by the live phase record) | `make test-itp` |
| Coverage of the RTL by make test's tests (top level and the itp, Viterbi and FDTS benches) | 90 % of lines and of branches, every cover point of the test plan | lines 99.4 % (2,540 of 2,555), branches 97.9 % (1,239 of 1,265), cover points 68 of 68 | `make coverage` |
| Mutants, 77 rows over every unit (49 in control logic, 40 chosen by hand) | every mutant killed or proved equivalent, at most two waived | 74 killed, 2 proved equivalent with eqy (M033, M037), 1 waived with its reason in `dv/mutants/waivers.tsv` (M004), none survived unwaived | `make mutants` |

The figures of this table are read from the logs of `.ci/run` (`JOBS` = 8)
on a clean clone of this tree, in which `test-top` gave 136 passes, 18
listed known failures and no other failure. Each BER point uses about
a million bits. The SNR is the target energy over the noise variance at
the Viterbi input.

Synthesis of the whole design (`make synth`: the OpenROAD flow's synthesis
step with the slang frontend, then OpenSTA at the ASAP7 slow corner on data
pins, before placement and with ideal wires) gave these figures on this
tree's RTL. The report script fails the target on a negative worst or
total setup slack, on a unit of `crb_rdc` missing from the cell report and
on a missing report section, and the timing fails on a cell without a
library model.

| Unit | Cells | Plan estimate |
|---|---|---|
| `crb_vit` | 251,209 | 70,000 |
| `crb_fdts` | 192,825 | 90,000 |
| `crb_eq` | 61,310 | 20,000 |
| `crb_itp` | 31,524 | 15,000 |
| `crb_regs` | 25,225 | 12,000 |
| `crb_tr` | 22,255 | |
| `crb_sfe` | 14,554 | |
| `crb_frc` | 11,745 | |
| `crb_sync` | 4,100 | |
| `crb_ram_sp` | 2,249 and four `fakeram7_256x256` macros | |
| `crb_reset_sync` | 5 | |
| Total | 617,001 | about 225,000 |

The worst setup slack is +452.3 ps at 3,125 ps with 50 ps of uncertainty and
the derived port delays, and the total negative slack is 0, on the
half-clock path from the held sector's beat count in `crb_frc` to the
falling-edge request register of `crb_ram_sp`. `make synth` took 46
minutes at a peak of 2.9 GB beside unit layouts. The counts of the
units whose RTL did not change differ by up to 0.6 % from the previous run
(`crb_eq`, 61,635). The cause was not looked into. `crb_fdts` lost 6,101
cells to the shared offset sums.

### Layout

The block is past 40,000 cells, so `make pnr` lays it out unit by unit,
every unit that `crb_rdc` instantiates, with the stock OpenROAD flow, one
`syn/config.mk` (the unit chosen by `CRB_UNIT`) and one SDC
(`syn/crb_rdc.sdc`: 3,125 ps, 50 ps of setup uncertainty, minimum and
maximum delays on every port, no timing exception), at the WC and BC
corners. Every unit is laid out whole, `crb_vit` at one of its eight
engines (`CRB_VIT_ENGINES`) and `crb_fdts` at two of its eight lanes
(`CRB_FDTS_LANES`), because the full units do not fit the memory of the
layout machine. At two lanes every lane of `crb_fdts` takes the lookahead
of the next beat, as lanes 6 and 7 do in the design. These can be raised,
and `make pnr` refuses a smaller size.

Before any layout starts, `make pnr` checks its unit list against the
instances in `rtl/crb_rdc.v`. It reads the core count and memory of the
machine (`PNR_CORES` and `PNR_MEMORY_GIB` can lower them) and runs the
units other than `crb_eq` and `crb_fdts` side by side, one job for each
12 GiB beyond 2 GiB kept for the system and at most one per core, with the
cores shared between the jobs, so one at a time on a 24 GiB machine. `crb_eq` and `crb_fdts` need most of a
24 GiB machine, so they then run one at a time with every core. `PNR_JOBS`
and `NUM_CORES` on the command line replace the derived values. Every unit
runs even when another fails, and the run ends with a table of every
unit's result and fails unless all pass.

Each unit runs in an empty folder of its own under `PNR_WORK`, because the
flow's make does not take the include files or the config as inputs and
would keep stages of an earlier run. Before the flow starts, the digests of
the RTL, include files, SDC, config, hook and report script and the size
settings are written to `inputs.txt` in that folder. The table takes a
unit's summary only if it ends in PASS, is newer than the run's `flow.log`
and `inputs.txt` matches the tree as it is when the table is made. A unit
whose flow fails or is killed, for lack of memory for example, has no
summary and fails. `make synth` also starts in an empty folder.

The flow's finish report gives the worst path over both corners only, so
a hook (`syn/pnr_corners.tcl`, run by the flow's own report step through
`POST_FINAL_REPORT_TCL`) reports each corner, the clock arrival, the
timed clocks, the delays on every port, any timing exception,
`check_setup` and the parasitic annotation. `tools/pnr_report.py` reads
these and the flow's reports and fails a unit on:

- a negative or violated slack of any path group at either corner, for
  setup, hold, recovery or removal, or a group with no path;
- a router DRC violation (router log, route metric and DRC report must
  agree), a net without a route or a driver whose net is only partly
  routed;
- a port without both a minimum and a maximum delay, a clock other than
  3,125 ps on `clk`, an unconstrained endpoint or any timing exception;
- a report that is missing, cut short, of another unit, older than the
  stage before it, or a run whose SDC differs from the tree's.

A unit without reset flops has no recovery or removal check, and the
script says so from the final netlist.

Every input of a unit is launched by a flop of another unit on the same
clock tree, so the SDC's input delays come from the clock arrivals that CTS
gave eight units (`crb_sync`, `crb_sfe`, `crb_tr`, `crb_itp`, `crb_frc`,
`crb_regs`, `crb_vit` and `crb_ram_sp`). These come from the flow's own
`cts` step, run with `syn/config.mk` on the earlier port delays with timing
repair skipped, and read with OpenSTA's `report_clock_latency`. That run is
not one of the make targets. The minimum input delay is the earliest
arrival, 67.9 ps (`crb_sync` at BC), plus the fastest clock-to-Q of the
library's flops at BC, 32.2 ps, so 100.1 ps. The maximum input delay is 30 %
of the period plus the latest arrival, 414.0 ps (the RAM macros of
`crb_ram_sp` at WC), so 1,351.5 ps. Every unit output gets the window that
its receiver's inputs assume, a maximum delay of 1,773.5 ps (the period less
1,351.5 ps) and a minimum of -100.1 ps, whether it leaves a flop or logic
(the RAM requests, raw beats, fault and status outputs of `crb_frc` and the
read data mux of `crb_ram_sp`).

Some nets cross `crb_frc` through logic to an output in the clock they
arrive, where that window leaves no time, and the beat sideband of the
front end selects the equalizer's coefficients ahead of its multipliers in
the clock it arrives. Each of these nets leaves a flop of its sender with
no logic after it, so the SDC gives the sender a tighter output budget and
every receiver the matching earlier input:

| Nets | Sender | Receivers | Maximum delay |
|---|---|---|---|
| `sfe_sb` | flop of `crb_sfe` | `crb_eq` (coefficient select), `crb_frc`, `crb_tr` and `crb_regs` | settle by 664.0 ps (8 % of the period after the latest arrival) |
| `sfe_envelope`, `sfe_baseline` | flop of `crb_sfe` | `crb_frc`, to `frc_beat_fault` | settle by 664.0 ps |
| `tr_lol` | flop of `crb_tr` | `crb_frc`, to `frc_beat_fault` | settle by 664.0 ps |
| `sync_done`, `sync_miss`, `sync_replay`, `sync_tag`, `sync_abort` | flops of `crb_sync` | `crb_frc` (RAM strobes, buffer events) and `crb_regs` | settle by 664.0 ps |
| `regs_cmd_valid`, `regs_cmd_op`, `regs_cmd_tag`, `regs_flt_autolock` | flops of `crb_regs` | `crb_frc`, to the RAM strobes and buffer events | settle by 664.0 ps |

The other paths of `crb_frc` from port to port, from the front end's
full-scale flags and from `regs_capture_en`, were taken out in the RTL.
The full-scale flags and the sideband of a beat are rebuilt inside
`crb_frc` from the beat it sends to the front end, so saturation is judged
a clock early and registered, and the envelope and baseline compares are
reduced as trees. The RAM address follows the read request, the overflow
of a capture no longer waits for the discard decision, and the RAM write
strobe takes its own copy of that decision. The erasure of every beat and
every status stay as the specification gives them.

Every input is driven by a `BUFx2` cell, the
flow's own port buffer, and every output carries 3.898 fF, the platform's
synthesis load of four `BUF_X1` inputs. The
routed clock of `crb_sync` arrives earlier than its CTS estimate (55.0 ps at
BC), so the minimum input delay is about 13 ps later than that arrival
would give. The RAM macros' clock pins sit about 300 ps later on the tree
than the earliest flops, so `crb_ram_sp` takes its requests on the falling
edge, half a clock after they are launched and still in the same clock.
It is laid out on a 180 x 140 um die.

Slack is in ps at WC and BC after routing. The first six rows are of runs
on this tree, with its RTL, SDC, hook and report check. The other five are
of runs on the same RTL of their unit and on an SDC whose port delays are
the same as this tree's, but they were not laid out again after the SDC
lost the budget of the FDTS parts and the hook and the report check gained
their new checks, so the current check has not passed them.

| Unit | Size laid out | Cells (synth / placed) | Die area (um2) | WC setup / hold | BC setup / hold | Router DRC | Unrouted nets | Result | Make target |
|---|---|---|---|---|---|---|---|---|---|
| `crb_fdts` | two lanes (`CRB_FDTS_LANES` = 2) | 58,195 / 69,068 | 15,127 | +94.55 / +56.25 | +1,019.22 / +26.26 | 0 | 0 of 68,852 | pass | `make pnr-crb_fdts` |
| `crb_frc` | full | 10,898 / 14,949 | 4,247.65 | +9.19 / +20.89 | +352.23 / +24.67 | 0 | 0 of 14,740 | pass | `make pnr-crb_frc` |
| `crb_sfe` | full | 14,160 / 15,367 | 3,684.61 | +66.05 / +27.09 | +464.48 / +27.62 | 0 | 0 of 15,027 | pass | `make pnr-crb_sfe` |
| `crb_sync` | full | 4,041 / 4,822 | 2,071.34 | +336.90 / +9.70 | +477.30 / +15.67 | 0 | 0 of 4,515 | pass | `make pnr-crb_sync` |
| `crb_reset_sync` | full, 16.2 um die | 5 / 117 | 262.44 | +1,072.14 / +75.22 | +1,193.97 / +3.67 | 0 | 0 of 15 | pass | `make pnr-crb_reset_sync` |
| `crb_ram_sp` | full, four macros | 2,249 / 5,493 | 25,200.00 | +174.02 / +133.46 | +255.73 / +61.22 | 0 | 0 of 4,981 | pass | `make pnr-crb_ram_sp` |
| `crb_tr` | full | 18,704 / 20,047 | 5,089.54 | +103.13 / +28.72 | +454.57 / +24.70 | 0 | 0 of 19,593 | passed the earlier check | `make pnr-crb_tr` |
| `crb_regs` | full | 25,591 / 34,565 | 9,685.91 | +245.09 / +44.24 | +409.60 / +35.64 | 0 | 0 of 33,374 | passed the earlier check | `make pnr-crb_regs` |
| `crb_vit` | one engine (`CRB_VIT_ENGINES` = 1) | 34,102 / 36,179 | 9,557.21 | +899.40 / +43.84 | +1,094.04 / +18.31 | 0 | 0 of 34,865 | passed the earlier check | `make pnr-crb_vit` |
| `crb_itp` | full | 30,927 / 31,346 | 8,234.66 | +562.16 / +35.96 | +1,098.81 / +30.87 | 0 | 0 of 30,302 | passed the earlier check | `make pnr-crb_itp` |
| `crb_eq` | full | 60,267 / 63,715 | 16,066.6 | +204.10 / +53.94 | +998.76 / +20.27 | 0 | 0 of 61,946 | passed the earlier check | `make pnr-crb_eq` |

The six runs of this tree ran on the 8-core machine with 24 GiB, the
first five beside one another and `make synth`, and `crb_ram_sp` beside
`.ci/run` and the gate-level runs. The detailed route of `crb_fdts` took 61
minutes with 6 cores at a peak of 18.2 GB. Each of
these six passed every check of the report script: every port with both
delays, the 3,125 ps clock, no exception, no unconstrained endpoint and
every driver's net fully annotated. A full `make pnr` has not been run on
this tree.

Before the offsets shared their sums, `crb_fdts` at three lanes (83,987
cells, 98,583 placed) met setup after the clock tree (+124.14 ps at WC), but
its detailed route was killed for lack of memory at 24.3 GB with 8 threads.
At three lanes with the shared sums it has 73,931 cells and was not routed.

The `crb_frc` layout meets setup at WC by 9.19 ps.

Recovery and removal of the reset are met at both corners in every unit
of the table with reset flops. At BC the routed clock reaches the earliest flops of
`crb_sfe` at 69.84 ps and of `crb_eq` at 136.13 ps, after the 67.9 ps that
the minimum input delay assumes, and those of `crb_sync` at 55.00 ps and of
`crb_reset_sync` at 31.03 ps, before it. The latest arrival at WC in the
`crb_ram_sp` run, 477.70 ps at the RAM macros, is later than the 414.0 ps of
the clock tree estimate behind the maximum input delay.

`make sta-assembled` times the block as assembled. It links `crb_rdc` from
the netlist of `make synth` (same `BUILD`, or `SYN_NETLIST`) and replaces
each unit with a finished full-size layout under `PNR_WORK` by that
layout's routed netlist and the parasitics the flow extracted from it.
`crb_vit`, `crb_fdts` and any unit whose layout has not
finished keep their synthesized netlist, unplaced and with an ideal clock,
and the target prints where each unit came from. Setup is timed with the
ideal clock of the synthesized units at each end of the SDC's window of
clock arrivals (67.9 and 414.0 ps), and hold at the earliest. The nets
between units carry no wire, because the block has no floorplan.

It has not been run on this tree. We ran it on the netlist of `make
synth` of the RTL before the context offsets shared their sums (the same
RTL in every unit but `crb_fdts`), with the eight layouts `crb_tr`,
`crb_frc`, `crb_regs`, `crb_itp`, `crb_ram_sp`, `crb_sfe`, `crb_sync` and
`crb_eq` of the earlier SDC, so 8 of 11 units routed, with `crb_vit`,
`crb_fdts` and `crb_reset_sync` synthesized. It passed in 20 minutes at a
peak of 3.7 GiB, with 0 unconstrained endpoints:

| Corner | Check | Worst slack (ps) | Worst path |
|---|---|---|---|
| WC | setup | +357.7 | `crb_frc` to the falling-edge RAM address register of `crb_ram_sp`, at either clock arrival |
| WC | hold | +31.3 | `pwdata` port to a command register of `crb_regs` |
| BC | setup | +975.8 | the same `crb_frc` to `crb_ram_sp` path, at either clock arrival |
| BC | hold | +11.9 | `crb_sync` decoder-stream flops to the `dec_erasure` and `dec_nrz` ports |

Every worst path crosses a unit boundary. The worst paths through the
ports of each routed unit are all positive at both corners, the least
being the `crb_frc` to `crb_ram_sp` path above for setup, and for hold
the decoder-stream outputs of `crb_sync` and the APB inputs of
`crb_regs`.

### Gate-level simulation

The synthesized netlist of this tree's RTL runs in Icarus Verilog 13 with
the ASAP7 cell models and a testbench model of the RAM macro, from unknown
initial values (details in the verification notes). Both checks passed
again on this tree's netlist of `make synth` (the sector run took 7 min
20 s beside `.ci/run`). The clock and time figures below are of the
previous netlist.

| Check | Result | Make target |
|---|---|---|
| Every control output known after reset, an APB read in the first clock after each of three resets returns the reset value, then every register of the reset table | pass, 339 clocks, 0 errors, 1 min 12 s | `make gls-reset` |
| A 64-byte sector live, held and retimed, then live with the gain, baseline and LMS loops on, every beat against the written data | pass, 256 beats over 844 clocks, 0 errors, 4 min 47 s | `make gls-sector` |

The same testbench passes on the RTL (`make gls-rtl-reset`, `make
gls-rtl-sector`). The sector stimulus is open-loop and noiseless, so these
runs do not cover the live timing loop, fault detection or erasures.

### CI time

`.ci/run` on a clean clone of this tree's code (before the last README
edits) with an empty `HOME` passed in 1,408 s on the 8-core machine with
8 jobs, beside the gate-level runs and one unit layout (mutants 1,062 s).
An earlier run passed in 1,137 s on the same machine, while
`make sta-assembled` ran beside it (coverage 857 s, mutants 779 s,
formal-replay 591 s, test-top 380 s). Held to two cores with
`taskset -c 0,1`, so with 2 jobs, it passed in 2,390 s while the
gate-level simulations ran on the other cores (mutants 1,560 s, coverage
785 s, formal-replay 234 s, test-top 178 s).

## Known issues

Features and targets that are not met:

- A full `make pnr` has not passed on this tree. Six units were laid out
  on it and pass every check (`crb_fdts`, `crb_frc`, `crb_sfe`,
  `crb_sync`, `crb_reset_sync` and `crb_ram_sp`). `crb_tr`, `crb_regs`,
  `crb_vit`, `crb_itp` and `crb_eq` were not laid out again after the
  SDC lost the budget of the FDTS parts and the report check gained its
  checks of port delays, clock, exceptions, unconstrained endpoints,
  partial routes and stale reports. Their RTL and port delays are those of
  their earlier passing runs (see Layout), but the current check has not
  read them, and it fails any run made on the earlier SDC.
- `make sta-assembled` has not been run on this tree (see Layout).
- The unit budgets of the SDC add up at every unit-to-unit port (each
  output settles by the maximum input delay its receiver assumes), with
  the budget split of the nets that cross `crb_frc` through logic or
  select the equalizer's coefficients (see Layout). `make sta-assembled`
  timed them together with eight routed units in place and passed, but
  its nets between units carry no wire, because the block has no
  floorplan, and `crb_vit` and `crb_fdts` kept their synthesized netlists
  there with an ideal clock (see Layout).
- `crb_vit` is laid out at one engine and `crb_fdts` at two lanes, so
  the eight-engine detector and the eight-lane tentative detector have no
  layout, and `make sta-assembled` takes them as synthesized, unplaced and
  with an ideal clock. At three lanes `crb_fdts` was not routed (see
  Layout).
- A timing step of a whole symbol leaves the sampling phase and the
  tentative decisions right, one symbol early or late, so no rule of loss
  of lock declares it and every later bit reaches the decoder wrong and
  unerased (1,257 and 1,267 bits for +1.0 and -1.0 UI in `slip_declared`,
  a listed known failure, review row 56). Only a second mark or the
  decoder can see it. The fractional steps of the slip tests are declared
  by the swing rule or the threshold rule within the 65 beats that a
  declaration erases, so `slip_erased`, `slip_sweep`, `slip_half_ui`,
  `slip_after_coast`, `slip_asperity_tail`, the fractional steps of
  `slip_declared`, and `slip_half_ui_peak` and `slip_asperity_tail_peak` on
  the operating point that samples each transition at its peak, deliver no
  wrong bit unerased (review rows 74, 78, 79 and 81).
- A retimed pass without a seed measures every preamble pair and estimates
  over 16 beats where it can, and over two 8-beat drifts only when no
  16-beat estimate can land by `TR_SWITCH`. The error of *F* has two
  parts. One is the noise of the pairs' phases, each a DFT over two beats.
  The other is a gain error on the drift that depends on the captured
  phase and grows with the offset, because at one sample per symbol the
  third harmonic of the 2T preamble aliases onto the preamble frequency,
  so the measured phase departs from the sampling phase by a term that
  repeats every UI. Averaging the drifts of more pairs lowers only the
  noise, and only pairs whose second move still reaches beat
  `TR_SWITCH` / 8 can be used. At the reset `TR_SWITCH` that leaves at
  most three 16-beat drifts, and in the 8-beat passes of
  `retimed_short_estimate` none after the first. The tracking loop takes a
  wrong *F* up slowly, and the passes that miss the phase half of the lock
  rule are among those whose *F* is furthest from the value the loop
  settles at. An 8-beat estimate is about 1.4 times as noisy as a 16-beat
  one, and 6 of the 32 passes of `retimed_short_estimate` miss (0.100 to
  0.227 UI) with every byte right. A least-squares fit over every pair
  measured by then is no less noisy for 8 beats and only slightly less
  for 16. A beat that only a recorded span freezes counts as free unless
  its envelope is below the dropout threshold. A span over a dropout
  therefore still freezes the pairs of its low beats, and in the +500 ppm
  pass of `retimed_noseed_freeze` the estimate completes only at pair
  *b* + 29, whose second move lands after `TR_SWITCH`. That pass strays
  0.112 UI and posts a late loss of lock that erases 395 right bits.
  `retimed_span_preamble` (1 of 16 passes, 0.112 UI),
  `retimed_frozen_preamble` (2 of 16, up to 0.108 UI),
  `retimed_spare_estimate` (1 of 16, 0.102 UI), `retimed_spare_fallback`
  (1 of 6, 0.100 UI) and `retimed_half_frozen_pair` (2 of 8, 0.123 and
  0.129 UI) miss the phase half too, with every byte right. In
  `retimed_spare_estimate` the miss comes from the schedule instead,
  because the second move lands one beat after `TR_SWITCH`, so the first
  symbols judged still carry the first move's phase and the drift since
  it. All are listed known failures (review rows 72, 73 and 77).
- In `retimed_frozen_pairs` a full-scale sample of lane 3 on every eighth
  beat from beat 17, clipped at the rail of its own sign, freezes timing
  but is not erased with the test's `FLT_MASK` (0x1E1F1F01). The seven
  passes that deliver every byte carry 43 to 61 wrong bits unerased at the
  clipped samples, one pass at +300 ppm misses the sync mark, one of whose
  symbols is clipped, and delivers no byte, and one misses the phase half
  of the lock rule (0.138 UI). In the pass that misses the mark, the
  clipped symbol was sampled near -1 code and forced to -32, which starts
  a burst of three wrong bits, one more than the replay's sync tolerance
  (`ALT_SYNC_TOL` 2), while its sampling phase stays locked (0.081 UI).
  The other passes find the mark with one or no wrong bit. Every wrong
  bit left unerased in the test lies in the few bits after a clipped
  sample. A listed known failure.
- Retimed passes at large offsets do not all meet the lock rule. Every
  pass of `retimed_noseed_ppm` delivers every bit right, but one of 23
  posts loss of lock and erases 15,539 bits, and 2 stray up to 0.113 UI
  from their settled phase. `retimed_noseed_sweep` (24 more passes) has 4
  that miss the rule, one of which posts loss of lock and erases 1,251
  bits. `retimed_seed_kept` starts from a seed of half the offset and stays
  up to 0.153 UI off after `TR_SWITCH`, and `retimed_noseed_next` strays
  0.129 UI at -1,000 ppm. All are listed known failures, the first two also
  for their status and erasure checks. The Mueller-Muller detector's zero
  still moves by about 0.03 UI with the interpolator row, which a pass at
  an offset turns through once per raw-sample slip, and the retimed loop
  amplifies that near 500 ppm (review row 55).
- The recovery target after a thermal asperity is met on the draws of
  `asperity_lol_recovery` (40 codes, 300-symbol decay, -21 ppm),
  `asperity_recovery_peak`, the clean sectors of `slip_asperity_tail` and
  `slip_asperity_tail_peak` (-100 to +100 ppm) and the retimed passes of
  `asperity_spread_retimed`, under the conditions the specification
  states. With the asperity at data symbols 350 to 770
  (`asperity_spread_recovery`) every sector delivers every bit right with
  no loss of lock and no erasure, but one of 24 (data symbol 496,
  -184 ppm) strays 0.122 UI from its settled phase after the judged symbol,
  a listed known failure. Its asperity comes some 650 symbols after
  tracking starts, when *F* holds only about 60 % of the offset, because
  acquisition at the reset gain pulls in about a fifth of it. The coast
  advances the phase by *F* and drifts by the rest, and in the tail after
  the fault clears the tracking errors are biased the wrong way for about
  40 beats, which takes *F* further from the offset and the phase 0.13 UI
  off. What biases those errors was not found. No test measures the gain, baseline or LMS
  state, and the specification sets no tolerance for them.
  `fault_recovery` runs with loss-of-lock detection off and `FLT_TA` at
  200/100, outside those conditions. Bits decided between the end of the
  asperity fault and 64 symbols after the asperity ends can still reach the
  decoder wrong and unerased.
- The plan's budget has the first acquisition correction reaching the ADC by
  about symbol 216. It now arrives at symbol 240 to 264, because the DFT,
  CORDIC and word registers and the 4-clock external delay add up to 14
  clocks around the acquisition loop. The lock target itself is met
  (`make test-lock-many`).
- Timing recovery switches from the acquisition to the tracking detector
  by the clock and not by the beat. From the clock after beat
  `TR_SWITCH` / 8 leaves the front end it takes every Mueller-Muller error
  formed, so the tracking errors of the twelve beats below `TR_SWITCH`
  still in the detector are used, where the specification has acquisition
  errors below `TR_SWITCH` and tracking errors from it on. Where a timing
  freeze ends on one of those beats, the tracking errors of the first
  three replace the acquisition errors of beats 45 to 47 and carry their
  freeze, and the loop-freeze checker fires (`live_freeze_acquisition_end`,
  and the live passes of `retimed_own_frozen_variants`, listed for
  `sva.a_timing_released` and `sva.a_timing_after_holdoff`). At the
  operating point that samples each transition at its peak it fires in
  every one of the 48 passes of `live_freeze_end_peak`, whose freeze ends
  on beats 36 to 46, and in the live pass of each draw of
  `retimed_late_pairs_free` (listed for the same kinds). Every byte of
  those passes is right. Choosing the detector by each beat's own index
  cleared the checker on a copy, but at the operating point that samples
  each transition at its peak it raised the overshoot of *F* after
  acquisition and posted a false loss of lock in one sector of
  `coast_no_false_lol_peak`, so it is not in the design.
- A retimed pass without a seed whose own saturation freezes every
  preamble pair does not meet the lock target in general. Besides
  `retimed_own_frozen_preamble`, `retimed_own_frozen_variants` plays eight
  other patterns: 4 of 14 passes lock, 8 deliver every byte 0.105 to 0.262
  UI off, and 2 (lanes 3 and 5 clipped at -300 ppm, and every beat clipped
  at the peak-sampled operating point) end 0.305 and 0.330 UI off, post
  loss of lock and deliver 55 and 40 wrong bits unerased. Measuring a
  frozen pair from its beat whose own samples show no fault, with the set
  point moved to pair *B* - 14 so that a move of half a UI lands by beat
  *B*, locked 8 of the 10 passes of `retimed_own_frozen_preamble` on a
  copy. A single beat's preamble phase is about 1.4 times as noisy as a
  pair's, so the 16-beat drift of such a pass can be off by more than the
  drift itself. That change is not in the design.
- A false loss of lock after an asperity tail fails the recovery target
  (`asperity_lock_spread`, listed for its status, erasure and recovery
  checks). Four of its 15 sectors at data symbols 380 to 920 post loss of
  lock and erase every bit from the judged symbol on, all of them right.
  The swing rule's count reaches 16 inside its window after the asperity
  from decision errors that the baseline offset leaves in the tail, and
  the rule declares at the first judged error after the window. Whether a
  sector declares depends on the sectors played before it.
- A step early in the swing rule's window after an asperity is declared
  only when the window closes, beyond the 65-beat reach of the erasures,
  so wrong bits reach the decoder unerased (`asperity_tail_step` and
  `asperity_tail_step_blw_off`, each listed for its unerased-bit check).
  With the baseline loop on, two steps of 50 (+0.35 UI 482 symbols and
  +0.5 UI 464 symbols after the asperity start) leave 3 wrong bits
  unerased each. With the loop off
  every step of 8 leaves 63 to 101.
- At the operating point that samples each transition at its peak, with
  lane 3 at +31 on beats 17 to 47, `retimed_own_frozen_peak` locks 8 of
  32 retimed passes, with 1 to 4 failures in every draw of four. Every
  pass delivers 512 bytes, but four post loss of lock and erase 3,107
  bits, three deliver 1, 10 and 111 wrong bits unerased, and the rest are
  0.102 to 0.338 UI off. A listed known failure for its status, erasure,
  unerased-bit and both lock checks.
- The set-point rule takes the frozen pairs up to pair *B* - 12 as free
  even where later pairs are free. With lane 3 at +31 on beats 17 to 35
  only, so that pairs 38 to 47 are free, `retimed_late_pairs_free` locks
  8 of 32 retimed passes. Every pass delivers 512 bytes with no wrong bit
  unerased, two post loss of lock and erase 3,107 right bits, and the rest
  are 0.135 to 0.389 UI off. A listed known failure for its status,
  erasure and both lock checks, and for the loop-freeze checker in its
  live passes.
- Fresh draws of the loss-of-lock and recovery cases, from a probe run by
  hand (`make -f probe/lol.mk probe-lol`, not part of the suite, 3,360
  sectors with seeds of its own on both operating points), found failures
  that the suite's fixed draws do not show:
  - steps of +-0.5 UI at data symbols 1,200 to 2,400 (1,280 sectors): none,
    every step declared, 24 to 49 beats after it as inferred from where
    its erasures begin;
  - steps in an asperity's tail (960 sectors): 9 deliver 1 to 7 wrong bits
    unerased. In each the step comes 2 to 5 beats before the asperity
    fault clears, the swing rule's count reaches 16 within about 18
    errors, but the window after an asperity holds the declaration to the
    51st error, about 66 to 68 beats after the step and beyond the
    65-beat reach of the erasures;
  - the recovery target with the asperity at data symbols 350 to 770 (960
    sectors): 25 post a false loss of lock at the close of that window
    (22 of 480 at the operating point with transitions midway between
    samples), which erases 2,282 to 2,609 bits. In 7 of them the phase is
    within 0.08 UI of its settled value, and in the others it is 0.09 to
    0.17 UI off, from the drift of the case above;
  - the asperity alone at data symbols 1,000 to 1,150 (160 sectors): one
    false loss of lock, and 10 sectors with 7 to 60 wrong bits unerased,
    all 480 to 693 symbols after the asperity starts, between the end of
    its fault and the judged symbol, where the recovery target does not
    apply.
  In the tail a step inside the coast and a clean tail look alike to every
  measure that the lock detector has, and no window length, threshold or
  hold-off tried on the traces removed both the late and the false
  declarations. The upset of the decisions comes from a baseline offset of
  about one target level left after the asperity fault clears.

Open points and weaknesses:

- The live phase record keeps one value per buffer word (five beats), and
  the de-rotation applies the value of the beat read about one beat ahead
  of the output, slewed at 16 steps per beat. A fast live move can
  therefore leave a transient of a few tens of steps for the retimed loop
  to absorb. The record's 5-clock alignment assumes the external
  interpolator and ADC apply a word 4 clocks after it is set
  (`CRB_LIVE_PHASE_DELAY`). A short last word is never a de-rotation target
  of a complete pass.
- A live sector offers its frequency seed when its loss-of-lock threshold
  rule first arms, or at beat 192 when its loop is pinned at the live
  limit. A sector that does neither before a defect gives no seed, and its
  retimed pass starts from 0. The seed's ownership window of 8 clocks after
  a live sector's first beat relies on timing recovery never offering a
  seed in the first clocks of its own sector.
- A retimed pass makes its zero-phase-start move on its first free pair,
  with or without `ZPS_EN`. A pass whose preamble pairs are all frozen by
  its own fault detectors (a defect on every pair, not a recorded span
  alone) takes its measured pairs as free at its set point, pair
  *B* - 12, and makes one move and a 16-beat estimate there. In
  `retimed_own_frozen_preamble` (lane 3 clipped at +31 on beats 17 to 47,
  -300 and +300 ppm) every pass delivers every byte with no wrong bit
  unerased, but only 2 of 10 meet the lock rule, and one posts loss of lock
  and erases 3,107 right bits, a listed known failure (review row 82). The
  clipped code sits 19 to 28 codes above the sample it replaces, which
  moves the phase of every pair by 0.03 to 0.16 UI in the head model. Most
  of that shift cancels in the drift, but the one move takes it whole, and
  no detector error can be used before `TR_SWITCH` because every beat up
  to 48 is frozen, so most passes start tracking 0.10 to 0.16 UI from
  their settled phase. Two passes need a move of 56 and 58 steps, which
  reaches the samples one beat after beat *B*. Two kinds of span beat count as free for the estimate
  although their samples can be disturbed: the beat ahead of an asperity's
  raise, where the recorded span starts one beat early, and the lead
  beats, whose interpolator taps reach into the defect. No test measures
  their effect. The estimate and the second move are applied in the clock
  the angle arrives.
- The erasures of a loss of lock reach back 65 beats, the beats still in
  the main detector, and not the few in the framing stage. A step must
  therefore be declared within 65 beats. The slip tests check the result
  (no wrong bit unerased) but not the delay of each declaration, so the
  margin to the reach is not measured by a make target. It is smallest
  after a freeze and after an asperity, where the longer run applies.
- The thresholds of the swing rule (armed at 4 *S* <= *L*, a count that
  rises at 16 *S* > 7 *L* and falls otherwise, declared at 16) and the
  windows after an asperity (50 tracking errors with the baseline loop on,
  96 with it off) are fixed. They were chosen from traces of
  the top-level tests on both operating points, taken with a probe copy of
  the lock detector, which no make target repeats. On traces of the slip
  tests drawn with two more seeds on each operating point, the latest
  declaration came 66 beats after its step, and one step early in the
  tail window of a peak-sampled sector left 1 wrong bit unerased. The margin between the worst sustained swing of a
  sector whose phase is right (the unfrozen overdrive of `loop_freeze` and
  the gain loss of `freeze_alignment`) and the weakest fractional step is
  small either way. The 0.25 UI steps and the ramps can stay below the
  swing threshold and are then declared by the threshold rule. A channel,
  target or noise level outside those of the suite has not been tried. A
  gain disturbance that is not flagged within about 16 beats and keeps
  the swing above 7/16 *L* for most of 16 errors is declared as loss of
  lock.
- `make test-top` (`asperity_lol_recovery`, `asperity_lol_recovery_blw_off`,
  `asperity_recovery_peak`, `asperity_spread_recovery`,
  `asperity_spread_retimed` and the clean sectors of the two
  `slip_asperity_tail` tests) shows no false loss of lock on the tails it
  plays, and `asperity_lock_spread` shows four (see Known issues). A tail
  that still upsets the decisions enough to bring the count to 16 after
  the window is declared. With the baseline loop off, a step in about the
  first 30 errors of the 96-error window is declared too late for the
  erasures to reach its first bits (`asperity_tail_step_blw_off`).
- Both rules arm only after twice the lock count of tracking errors
  (the threshold rule at half the lock threshold, the swing rule at 4 *S*
  <= *L*), and they stay armed through a timing freeze, so the resettling
  after a harmless coast must stay below both thresholds. The tracking
  error of a beat with the asperity fault active disarms the threshold
  rule only. The acquisition limit at beat `FLT_LOL[31:16]` is not applied
  in a sector that has had an asperity beat before it, and applies instead
  `FLT_LOL[31:16]` beats after the last asperity beat. `make test-top`
  (`slip_asperity_tail`, `slip_asperity_tail_peak`) plays steps of 0.35
  and 0.5 UI either way 450 to 850 symbols after the start of a 40-code
  asperity decaying over 300 symbols, with the baseline loop on, and every
  step is declared with no wrong bit unerased. A step early in the window
  is declared at the first judged error after the window, close to the
  65-beat reach of the erasures, so a step just as the asperity fault
  clears has little margin, and in `asperity_tail_step` two are declared
  beyond it. A replay
  pass whose own asperity detector is out of reach (`ALT_FLT_TA`) gets no
  disarm from a recorded asperity span. The held
  pass of `retimed_auto_mode` is such a pass, and neither rule declares on
  its asperity tail, because the swing drops the shared offset. A quick
  slip whose averages peak below both thresholds is not declared. The never-locked check at beat
  256 does not judge a sector shorter than that. A loss of lock freezes the
  adaptation loops only on the beats that leave the front end after it is
  declared, so the errors already in their pipelines still update the LMS,
  gain and baseline loops.
- The request and data properties of the replay proof are bounded (depth
  30 from reset, `CAPT_TAIL` held at 0). `make formal-replay-induct`
  (outside CI) tries them by induction, but it has not been run on this
  RTL. The pass bound is proved by induction under the harness's contract,
  so the full-size figures are checked only in simulation.
- The lock margin of the live loop is 0.023 UI over 202 sectors (0.1 UI
  less the worst excursion of 0.077 UI in `make test-lock-many`). The worst
  sectors of that run start at about +-0.2 to 0.4 UI. The aliased third
  harmonic of the 2T preamble may bias the DFT, which has not been checked.
  The reset gains were tuned on the loop tests' {24, 24, -24, -24} channel,
  and the tracking detector's slope depends on the target, so another
  target needs its own tracking gains. On the head model's
  {1.0, 0.4, -0.1} symbol-response channel the samples do not depend on
  the sampling phase, so timing cannot be measured there. `TR_SWITCH` must
  not exceed the preamble. With the timing loop disabled, timing recovery
  never reports lock, so every captured sector counts as never locked and
  the automatic mode always retimes. The alternate gains were tuned for a
  retimed acquisition latency two clocks longer than the one built and
  have not been tuned for it.
- The loss-of-lock kind of a sector counts a declaration up to 16 clocks
  after the sector's last beat has left the front end, or until the next
  sector starts there. A later declaration is lost from its status.
- A saturation window that reached its count keeps the fault raised through
  the whole next window, so up to two windows of beats after the last
  full-scale code are flagged and frozen.
- Span merging uses `FLT_SPAN_MERGE` (reset 40 beats), the smallest
  distance that merges the 40 draws of `spans_asperity`. Other draws of
  the same asperity can still record two spans at that distance, as
  scratch runs of the fault model (not a make target) showed. A distance
  of 40 also joins defects whose spans lie up to 40 beats apart, so their
  replay erases and freezes the clean beats between them. In the model, a
  few clean noise-free sectors raise the asperity fault at the reset
  `FLT_TA`, and `spans_asperity` redraws such sectors.
- A live sector that starts while a finished capture waits for the held
  sector's status is not captured, so in a run of sectors shorter than
  about 70 beats at the minimum gap only some can be replayed.
- A capture that waits for the held sector's status takes
  `BUF_STATUS.LOCK_LOST` at its last beat, so a loss of lock declared for
  it between its last beat and its completion shows only in its own
  status. A capture counts `tr_lol` only from its own first beat at the
  front-end output on, which relies on the minimum gap.
- The one-beat close of a pass pre-empted before its first beat carries
  zero codes and no fault detector judges it, but the beat still enters
  the front end and the adaptive loops. `preempt_blank_close` cuts held
  passes only, with the loops off.
- If the replay buffer missed a clock while `crb_itp` is ready, the missing
  beat would be read as zeros. The buffer's reader keeps up by design and a
  bound checker flags a gap. The slip bound of the specification (81.2
  samples against 90 of headroom, with the retimed limit at 1,250 ppm)
  holds only while neither timing loop is held at its integrator limit, and
  the reset `CAPT_TAIL` of 12 beats leaves one beat over the 11 the bound
  needs.
- The interpolator's coefficient table (a Kaiser-windowed sinc, 10 bits)
  has an interpolation error on a PW50 2.0 read-back signal and a row
  delay error that grows toward the Nyquist frequency. No make
  target measures either. The table's generator prints both
  (`python3 dv/model/itp_coef.py --error --delay`).
- The baseline loop is driven by the detector's error, which reaches it 15
  clocks (120 symbols) after the sample, so it removes only slow wander.
  Step sizes depend on the channel. The gain, baseline and LMS loops start
  at `ADAPT_START` (reset 384 symbols). With that value a channel gain error
  of a few dB is not taken out before the lock point or the sync mark of a
  512-symbol preamble, so `loop_gain`, `loop_gain_channel` and
  `loop_full_sector` program `ADAPT_START` = 0. A commit reloads the
  adapted coefficients from the table after any write to it, so firmware
  that rewrites every register before each commit restarts adaptation each
  time.
- Synthesized area is far over the plan's budget (620,779 cells against
  about 225,000 in `make synth`). The Viterbi detector, the tentative
  detector and the equalizer each come to two to three times their
  estimates. The largest cost is the 256 branch-metric squarers of the eight
  Viterbi engines.
- The adaptation start is counted by two copies of the same error-beat
  counter, one in `crb_sfe` and one in `crb_eq_lms`.
- `SECT_STATUS.LOCKED` is taken one clock after the sector's last beat,
  while `BUF_STATUS.LOCK_LOST` waits for the loop's judgement of the last
  beats, so a sector that loses lock in its last few detector errors can
  report both. The depth of the 16-entry lock queue rests on a one-off
  simulation of the time from a sector's last beat to its status, which no
  make target repeats, and its overflow is checked only in simulation.

The limits of the tests themselves (checker scope and the assumptions of a
test) are listed in the verification notes (Limits of the tests).
