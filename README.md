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
| Mutants of `crb_vit`, `crb_fdts`, `crb_sync` and `crb_regs` | every mutant killed, at most two waived | 13 of 15 killed, 2 waived with reasons in `dv/mutants/waivers.tsv` | `make mutants` |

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
- `loop_full_sector` fails: of two 4,096-byte sectors with every loop closed,
  one (+0.3 UI, -150 ppm, +2 dB, 2 codes of offset, high-pass at 0.002 of the
  symbol rate) leaves its settled phase by 0.101 UI against 0.1 UI, an
  undershoot near symbol 320 and an overshoot near symbol 800 after the
  switch to tracking gains. Its data are right. It is listed as a known
  failure in `dv/tb/top.mk`.
- The RTL resets `TR_GAIN_ACQ` to 0x0B05, `TR_GAIN_TRK` to 0x0D07,
  `TR_SWITCH` to 0x180, `TR_LOCK` to 0x100200 and `ALT_TR_GAIN_ACQ` and
  `ALT_TR_GAIN_TRK` to 0x0B05 and 0x0D07, where the register map gives
  0x0A04, 0x0C06, 0x100, 0x100100, 0x0A04 and 0x0C06. `reset_mid_sector`,
  `pslverr` and `regmap_timing` fail for this reason and are listed as known
  failures in `dv/tb/top.mk`.
- Every bit of a replay pass is flagged as an erasure (`dec_erasure` 0xFF),
  because the thermal-asperity fault is raised on the replayed stream of a
  sector whose live pass has no fault (the pass status reads 0x00123100), so `replay_stale_tag`, `replay_lock_capture`, `replay_pass`,
  `replay_busy_release`, `replay_gap`, `replay_preempt`,
  `replay_preempt_pad`, `replay_commit_drained`, `replay_auto_retry`,
  `replay_lock_after_next`, `replay_gate_at_start`, `replay_reset`,
  `replay_held_exact`, `replay_tag_skip` and `fault_ta_sync` fail, and the
  retimed replay tests `retimed_lost_lock`, `retimed_ppm`,
  `retimed_six_defects` and `retimed_auto_mode` fail their written-data and
  status checks. `fault_asperity` fails because the decoder bits under an
  asperity's erasures differ from the model's. They are listed as known
  failures in `dv/tb/top.mk`.
- The replay and race tests `replay_stale_tag`, `replay_lock_capture`,
  `replay_pass`, `replay_busy_release`, `replay_overflow`, `replay_gap`,
  `replay_preempt`, `replay_preempt_pad`, `replay_commit_drained`,
  `replay_auto_retry`, `replay_lock_after_next`, `replay_gate_at_start`,
  `replay_reset`, `replay_held_exact` and `replay_tag_skip` fail because the
  replay buffer and its commands are not built. They are listed as known
  failures in `dv/tb/retry.mk`.
- `TR_LOCK`, `ALT_TR_MODE`, `ALT_TR_GAIN_ACQ`, `ALT_TR_GAIN_TRK` and
  `ALT_SPAN` are not built and answer PSLVERR, so `regmap_timing`, `pslverr`
  and `reset_mid_sector` (whose reset map includes them) fail and are listed
  as known failures in `dv/tb/retry.mk`.
- `make coverage` and `make pnr` do not exist yet. The mutants of `crb_tr`,
  `crb_frc` and the RAM wrapper do not run yet, because their features are not
  built.

Open points and weaknesses:

- The defect spans of a live sector reach the replay buffer only if no
  later live sector has ended by the time its status is posted. A short live
  sector (under about 70 beats) that follows at the minimum gap leaves the
  earlier sector's capture with no recorded spans.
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
- The line of mutant M017 of `crb_sfe` (the zero fraction bits of a live
  code) is gone, because the front end now takes quarter codes, and the line
  of M001 has moved from `crb_eq.v` to `crb_eq_lms.v`. The `crb_sfe` and
  `crb_eq` shares do not run in CI yet.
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
