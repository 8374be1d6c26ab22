# Cranesbill-RDC

Cranesbill-RDC is the read-channel data path of a disk-drive controller. It
takes eight 6-bit ADC samples per 320 MHz clock (2.56 GS/s) and hands NRZ
bits, a valid strobe and per-bit erasure flags to an LDPC decoder. It is
written in Verilog-2005 with SystemVerilog testbenches and bound SVA
checkers, and targets ASAP7 at 320 MHz.

```
 adc_data[47:0] ──► crb_frc ──► crb_sfe ──► crb_eq ──┬──► crb_vit ──► crb_sync ──► dec_* (decoder stream)
 read_gate ───────►  (sectors,    (gain,      (10-tap  │    (8-state     (sync mark,
                      gap, tags,   offset,     FIR)    │     Viterbi,     framing)
                      replay buf)  clip)               │     windows)
                        │  ▲                           ▼
                        │  └── crb_ram_sp        crb_fdts (tentative decisions,
                        │      (replay buffer)     ideal, error) ──► loops
                        ▼                              │
                     crb_tr ◄──────────────────────────┘
                        └──► phase_word[6:0]
 APB4 ◄──► crb_regs (shadow and active settings, status, irq) ──► every unit
```

## Features

- Sample front end with offset, digital gain, rounding and saturation,
  full-scale flags and envelope and baseline measures, a decision-directed
  gain loop and a baseline-wander loop with a fast feed-forward estimate for
  thermal asperities. Replayed samples enter with two fraction bits.
- 10-tap eight-lane FIR equalizer with sign-error LMS adaptation toward the
  target, a per-tap adapt mask and a per-sector choice between the table and
  the last adapted coefficients.
- Depth-2 signal-space FDTS/DF tentative detector built from the reference
  documents' construction: trit-weighted planes over shared multiplies, an
  AND/OR mapper and the in-clock lookahead over prior decisions. Tables are
  derived with SciPy's linear programming and loaded over APB.
- 8-state radix-4 Viterbi detector over overlapping windows (32 + 64 + 32
  symbols) in eight engines, with clipped branch metrics, modulo path
  metrics, a branch-enable mask and per-bit erasures with a guard.
- Sync-mark search with a programmable pattern, length and tolerance in a
  window, realignment, first and last flags, sync miss and short sectors.
- Sector sequencer with the 8-clock minimum gap, late start and sector tags.
- APB4 registers with shadow and active copies committed between sectors,
  per-sector status, counters and interrupts. The C header is
  `sw/crb_regs.h`.

## Running

The test command is

```
make ci
```

which runs `make lint` (Verilator and slang on both file lists), `make test`
(model, unit and top-level tests with the measured targets), `make elab`
(Yosys reads the whole design and rejects latches, combinational loops and
undriven or multiply driven nets), `make formal` (SymbiYosys proofs) and
`make mutants` (the listed units' planted faults, each on a copy). `make
synth` synthesizes and times the design on ASAP7 and needs
OpenROAD-flow-scripts in `$FLOW_HOME`. `.ci/run` installs SciPy and runs
`make ci`.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | RTL, one module per file, file lists `crb_rdc.f` (simulation) and `crb_rdc_syn.f` (synthesis, ASAP7 RAM macros) |
| `rtl/include/` | `crb_defs.vh` (widths, sideband, latencies), `crb_regmap.vh` (register map), `crb_fdts_defaults.vh` (generated reset tables) |
| `dv/model/` | Python reference model, FDTS table derivation, brute-force FDTS, floating-point Viterbi |
| `dv/unit/` | unit testbenches of `crb_fdts` and `crb_vit` |
| `dv/tb/` | top-level testbench |
| `dv/sva/` | bound SVA checkers |
| `dv/formal/` | SymbiYosys proof of the FDTS lane |
| `dv/mutants/` | mutant table (deliberate test bugs applied to copies) |
| `doc/` | `interface.rst` (ports and registers), `architecture.rst`, `design_review.rst` |
| `sw/` | C register header |
| `syn/` | synthesis config, SDC and timing script |

## Measured results

| Result | Target | Measured | Make target |
|---|---|---|---|
| Viterbi SNR at BER 1e-4, {32, 13, -3, 0} | within 0.5 dB of a floating-point Viterbi | 11.43 dB against 11.43 dB (gap 0.00 dB) | `make test-vit-ber` |
| Viterbi SNR at BER 1e-4, {24, 24, -24, -24} | within 0.5 dB of a floating-point Viterbi | 12.48 dB against 12.51 dB (gap -0.03 dB) | `make test-vit-ber` |
| FDTS against brute-force FDTS on unique samples | no mismatch | 0 mismatches on {32, 13, -3, 0}, on {16, 32, 16, 0} with the run-length code and on 24 random targets (12 of 3 taps, 12 of 4 taps), at least 20,000 samples each | `make test-fdts` |
| FDTS lane against nearest-neighbor search, 4-bit inputs, every context | proof | proved (SymbiYosys, k-induction) for {10, 4, -1}, {3, 6, 3} with the code and the random targets {2, 0, 3}, {9, 5, -4}, {4, 4, 4, 3} and {7, 4, 3, 2}, and at 6-bit inputs for the reset table {32, 13, -3, 0} | `make formal` |
| Delaunay pairs for {1.0, 0.4, -0.1} | the documents' nine pairs | reproduced | `make test-fdts-model` |
| {1, 2, 1} truncated squared distance | 5 at depth 1, 6 at depth 3 with the code, 2 without | 5, 6 and 2 | `make test-fdts-model` |
| Timing lock within 256 preamble symbols from +-0.5 UI at +-200 ppm, 20 sectors | every sector locked: phase within +-0.1 UI of its settled value from symbol 256 on, tentative preamble decisions right from symbol 256 | 20 of 20 locked, worst excursion after symbol 256 0.076 UI, latest first correct symbol 177 | `make test-top-lock_target` |
| LMS measure (table within 16 LSB of least squares, `EQ_LMS` = 0x18) | mean squared error of the adapted coefficients over the last 8,192 symbols at most 1.2 times that of the least-squares coefficients | 11.361 against a limit of 13.152 (least squares 10.960, start table 14.797) | `make test-top-loop_lms` |
| Gain measure from `FE_GAIN` 512 and 128 | `RB_GAIN` within 4 % of the least-squares gain | 257 and 254 against 254 | `make test-top-loop_gain` |
| Baseline measure, high-pass at 1/2,000 of the symbol rate | RMS of the 2,048-symbol error means from symbol 4,096 at most 0.4 | 0.211 (0.733 in the model without the loop) | `make test-top-loop_baseline` |
| Mutants of every unit (39 rows, 20 in control logic) | every mutant killed, at most two waived | 34 killed, 2 proved equivalent with eqy, 2 waived with reasons in `dv/mutants/waivers.tsv`, 1 survived (M040), in 12 min 44 s on a shared machine | `make mutants` |

Synthesis of the whole design (`make synth`: the OpenROAD flow's synthesis
step with the slang frontend, then OpenSTA at the ASAP7 slow corner on data
pins, before placement and with ideal wires) gave these figures.

| Unit | Cells | Plan estimate |
|---|---|---|
| `crb_vit` | 249,758 | 70,000 |
| `crb_fdts` | 195,533 | 90,000 |
| `crb_eq` | 49,651 | 20,000 |
| `crb_regs` | 24,875 | 12,000 |
| `crb_sfe` | 7,580 | |
| `crb_sync` | 4,377 | |
| `crb_ram_sp` | 1,981 and four `fakeram7_256x256` macros | |
| `crb_frc` | 728 | |
| `crb_tr` | 652 | |
| Total | 535,140 | 210,000 |

The worst setup slack is +1,386 ps at 3,125 ps with 50 ps of uncertainty,
on a path from the common terms to a plane difference of `crb_fdts`. The run
took about an hour with four jobs.

Each BER point uses about a million bits. The SNR is the target energy over
the noise variance at the Viterbi input. A full `.ci/run` (`make ci`) took 24 minutes on
an 8-core machine of the development flow.

## Known issues

Features that are not built yet:

- The timing-recovery detectors (zero-phase start, preamble acquisition,
  Mueller-Muller tracking) and the lock detector. The phase word follows the
  programmed phase and frequency. `tr_lock` is 0, so `SECT_STATUS.LOCKED`
  and the `LOCK_LOST` interrupt never set.
- The replay buffer with capture, the buffer commands and retry. The
  registers exist and `BUF_STATUS` stays Empty. The top-level test
  `stale_tag` fails for this reason and is listed as a known failure in
  `dv/tb/top.mk`.
- The lost-lock recovery target is missed: `retimed_lost_lock`,
  `retimed_ppm` and `retimed_auto_mode` fail. In `make
  test-top-retimed_lost_lock` (200 ppm from +-0.5 UI, an 800-symbol defect
  that inverts and clips the signal at data symbols 600, 1400 and 2100, five
  seeds each, saturation flagged without a timing freeze in the live pass,
  spans applied with a lead of 8 beats) every live pass at 600 and 1400
  comes out of the defect shifted by exactly one symbol and is right again
  at that offset, which gives its 369 to 830 wrong bits outside the defect.
  In the sector traced (600, seed 1) the live word moved by 109 steps (0.85
  UI) from beat 136 to beat 256, where the recorded span lies, against under
  0.1 step per clock before the defect. The retimed replay coasts over the
  span as specified and then tracks modulo 1 UI, so it settles on the
  slipped symbol too (one replay one symbol further), with 434 to 750
  unerased wrong bits in the nine retimed replays, while every erasure stays
  within 96 symbols of the defect. The buffered samples do not hold the
  slip, so no replay can undo it, and the case needs a defect that makes the
  live pass lose lock with well under half a UI of phase movement inside the
  span. The first sector keeps `BUF_STATUS.LOCK_LOST` clear (the live loop
  relocks on the slipped symbol and `FLT_LOL` is out of reach) and its
  replay runs held. The lost-lock sector of `retimed_auto_mode` is the same
  case. In `retimed_ppm` the replay at +1,000 ppm leaves 14 unerased wrong
  bits at the start of the data. Its trace shows the zero-phase move at
  about beat 35, so the pass gets about five beats of acquisition before
  `TR_SWITCH`, against a capture that still drifts by the 500 ppm the live
  loop could not follow. The replay at -1,000 ppm leaves 43 after the
  defect, where its live pass had 61.
- With `FLT_LOL` and `TR_LOCK` at their reset values, loss of lock is
  declared on some clean closed-loop sectors of the loop tests' channel.
  Run as `retimed_lock` but with `FLT_LOL` at reset, the -0.25 UI capture
  had all 3,200 data bits erased with none wrong, and its replay 2,731. The
  retimed and closed-loop fault tests keep loss of lock out of reach for this
  reason.
- Dropouts, weak or inverted stretches of up to 800 symbols and phase steps
  inside a dropout all leave the live timing loop locked when its fault
  freezes timing, so the lost-lock tests let saturation erase without
  freezing timing in the live pass (`FLT_MASK` 0x1E1F1F1E).
- `make coverage` and `make pnr` do not exist yet.
- `make mutants` fails, because mutant M040 of `crb_tr` survives. It turns
  every replay pass into a retimed one inside `crb_tr` (zero-phase start
  after the recorded slew beat, the retimed slew count, the alternate gains
  and limits) while the replay accumulator stays at 0 and the phase word
  holds, so only the lock detector's view of a held pass can differ. No test
  catches it yet, `held_lock` included.

Open points and weaknesses:

- The loss-of-lock kind of a sector counts a declaration by timing recovery
  up to 16 clocks after the sector's last beat has left the front end, or
  until the next sector starts there. A later declaration for that sector
  is lost from its status. The fault detectors also rely on timing recovery
  restarting its lock state on the first beat of every sector (a bound
  assertion checks it).
- A saturation window that reached its count keeps the fault raised through
  the whole next window, so up to two windows of beats after the last
  full-scale code are flagged and frozen.
- The asperity measure spans two beats only, so with data on top of a
  decaying asperity it can cross the clear threshold and return, and one
  asperity can record several spans.
- A sector that lost timing lock cannot be recovered by a replay, because the
  buffered samples are not retimed (second review, case 11 in
  `doc/design_review.rst`). This needs an architecture change.
- Synthesized area is far over the plan's budget (535,140 cells against
  about 210,000 in `make synth`). The Viterbi detector, the tentative
  detector and the equalizer each come to two to three and a half times their
  estimates. The largest cost is the 256 branch-metric squarers of the eight
  Viterbi engines.
- `make synth` times the netlist before placement with ideal wires and
  reports hold only for reference. No layout has been run.
- An aborted replay pass will post its sector status with nothing that marks
  it as aborted. This must be added with the replay buffer.
- The generated FDTS tables never use the two fraction bits of the base and
  feedback coefficients or the "must be 0" mapper code, so the unit testbench
  reaches those only through the model's `--flip-planes` option and directed
  cases.
- The Python model has no fault detectors or loops, so the top-level tests
  keep the fault thresholds out of reach.
- Mutant M035 of `crb_frc_buf` (the slew-beat capture) is waived as
  equivalent in operation, an argument from the interface rules (one
  `tr_slew_done` per live sector, a captured beat in every clock of the
  sector) that no proof checks.
- The baseline loop is driven by the detector's error, which reaches it 15
  clocks (120 symbols) after the sample. It removes a slow drift but cannot
  follow the faster part of the wander of a high-pass channel, and a
  DC-free channel (a Lorentzian transition response) shows almost no wander
  for it to remove.
- The gain, baseline and LMS loops adapt from the first beat of a sector, so
  during preamble acquisition they also take the errors of wrong tentative
  decisions. No register delays their start.
- The LMS loop and the timing loop can trade delay, because nothing in the
  equalizer pins its delay: at a coarse LMS step the FIR shifts its delay
  while the sampling phase drifts the other way, and the data stay right.
  With an earlier timing loop this pushed the lock rule's excursion to 0.16
  to 0.25 UI at step 4 in `loop_back_to_back`. With the current one
  `loop_back_to_back` at step 4 meets the rule (worst excursion 0.087 UI in
  `make test-top`). The drift has no bound by design and is known only
  from these runs.
