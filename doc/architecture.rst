Cranesbill-RDC architecture notes
=================================

The block runs in one 320 MHz clock domain and moves eight samples per clock
from unit to unit as a beat. A beat carries eight lanes (lane 0 earliest) and
a 14-bit sideband: valid, start and end of sector, replay, fault, the 8-bit
sector tag and the late-start flag. No unit stalls and nothing has
backpressure. Each unit delays the sideband by exactly its own latency, so
two sectors can be in the pipeline at once and every unit resets its
per-sector state on the start-of-sector beat.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 16 56 14

   * - Unit
     - Module
     - Job
     - Latency
   * - Sequencer, faults, retry
     - ``crb_frc``
     - Registers the ADC bus, cuts sectors from the read gate, keeps the
       8-clock minimum gap, hands out tags, tracks drained. Later also
       captures and replays sectors and runs the fault detectors.
     - 1 (port to front-end input)
   * - Front end
     - ``crb_sfe``
     - Input select, offset and baseline subtraction, digital gain,
       rounding and saturation, full-scale flags, envelope and baseline
       measures.
     - 2
   * - Equalizer
     - ``crb_eq``
     - 10-tap FIR on eight lanes, 80 multipliers.
     - 4
   * - Tentative detector
     - ``crb_fdts``
     - Depth-2 signal-space FDTS/DF with 16 planes, an 8-term AND/OR mapper
       and the in-clock lookahead. Also forms the ideal sample and the error.
     - 6
   * - Timing recovery
     - ``crb_tr``
     - Phase accumulator, second-order loop filter, slew-limited phase word.
     - 1 (phase register)
   * - Main detector
     - ``crb_vit``
     - Eight radix-4 Viterbi engines over overlapping windows.
     - 68
   * - Sync and output
     - ``crb_sync``
     - Sync-mark search, realignment, framing and the decoder stream.
     - 3, or 4 when the data does not start on lane 0
   * - Registers
     - ``crb_regs``
     - APB4 slave, shadow and active settings, commit, status, counters,
       interrupts.
     -

The shared pieces are ``crb_reset_sync`` (two-flop release), ``crb_ram_sp``
(the replay buffer, four 256 x 256 banks behind ``crb_ram_bank``, which is a
behavioral model in simulation and the ASAP7 ``fakeram7_256x256`` macro in
synthesis) and the include files ``crb_defs.vh`` (widths, sideband, table
sizes, latencies), ``crb_regmap.vh`` (register offsets and reset values) and
``crb_fdts_defaults.vh`` (the generated reset tables).

Front end and equalizer
-----------------------

The front end subtracts the offset in quarter codes, multiplies by the gain in
its own stage and rounds and saturates in the next, so its latency is two
clocks. Outside a sector it outputs zeros, which clears the equalizer's
history before every sector because the minimum gap is longer than the FIR.

The equalizer keeps the last nine samples of the previous beat, multiplies in
the first stage and sums the ten products of each lane in a three-stage adder
tree with the rounding and saturation in the last stage.

Tentative detector
------------------

The detector follows the construction of the reference documents ("Fixed
Decision Delay Detector for Intersymbol Interference Channel", Sections IV and
V, and the signal-space partitioning paper on FDTS, Sections III and VI).
Each equalized sample is multiplied once by f0, f1 and f2, and the common
terms u0, u1 and u2 are formed by adds. Every plane weight is a trit vector
over the common terms, so a plane costs adds only. Per lane and plane the
exact difference of the dot product and the base threshold is formed once and
narrowed. The eight context offsets of a plane are computed once per sector
from the table and shared by all lanes.

For every lane and context the comparisons and the mapper give a conditional
decision in the stages before the loop. In the last stage a chain of eight
8-to-1 selections, seeded by the last three decisions of the previous beat,
resolves the beat. This chain is the only feedback path in the unit. Lanes 6
and 7 need the first two samples of the next beat, which costs one clock of
latency. The pipeline has six stages.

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
     - the chain of eight 8-to-1 selections
   * - 6
     - ideal sample from a 16-entry table of the target, error and the output
       registers

The plane difference is registered inside ``crb_fdts_lane`` because the path
from the common terms to a conditional decision took 2.6 ns in a trial
mapping, against 3,075 ps. The context offsets and the ideal table are formed
from the register tables through one register stage.

Main detector
-------------

Window *w* decides symbols 64w to 64w+63 with a 32-symbol warm-up before it
and a 32-symbol tail after it. An engine takes two symbols per clock, so a
window takes 64 clocks and a new window starts every 8 clocks. Eight engines
in strict rotation keep pace, and the rotation pointer carries across sectors.
With the 8-clock minimum gap the engine that the first window of a new sector
needs has always finished. Within a sector an engine gets its next window in
the clock of its last read, so there is no slack, and at the minimum gap
window 0 of the next sector has four clocks to spare. A bound assertion checks
that a window is never given to a busy engine. Each engine keeps its own
window sample buffer, two branch-metric blocks of 16 squared distances (the
distance saturates before the square, which is exact because every distance
above 181 clips at every shift) and a register-exchange survivor of 64 bits
per state, and takes the settings of a sector from its first beat. A path
that has used a removed branch keeps a flag so that it loses every compare
against a clean one. The add-compare-select is one 12-bit add, six
parallel 12-bit modulo compares and a one-hot select per state. Branch
metrics are formed in the pipeline before it.

Sync and framing
----------------

The search compares the last ``SYNC_LEN`` decided bits at all eight bit
positions of a beat in parallel, with the popcount pipelined, and the first
match in the window wins. A shifter then realigns the data bits so that the
first one is lane 0 of the first decoder beat. When the first data bit is not
on lane 0 the first decoder beat waits for the next Viterbi beat, so the unit
takes one clock more for that sector. The status of a sector is posted 3
clocks after its end beat leaves the Viterbi detector, or 4 when a short
sector's last bits go out in the clock after its end.

The sequencer registers the ADC bus and the read gate, so a beat sampled at
the port enters the front end one clock later. The end of a sector needs the
gate seen low in the next clock, which this register provides. Drained is
counted from the first beat sampled at the port to the sector's status leaving
the framing stage, so a commit in the clock in which a first beat is sampled
still comes first.

Loops
-----

.. list-table::
   :header-rows: 1
   :widths: 22 30 22 26

   * - Loop
     - Detector input
     - Latency (clocks)
     - Freeze
   * - Timing, acquisition
     - front-end output, known 2T pattern
     - 2 + 2 + 2 + 4 = 10
     - coasts at the held frequency
   * - Timing, tracking
     - equalized and ideal samples
     - 2 + 4 + 6 + 2 + 2 + 4 = 20
     - coasts at the held frequency
   * - LMS
     - error and the delayed FIR inputs
     - about 16
     - holds coefficients
   * - Gain
     - error times ideal sample
     - about 16
     - holds gain
   * - Baseline wander
     - error, or the front-end baseline estimate in thermal-asperity mode
     - about 16, 3 in thermal-asperity mode
     - holds the estimate

The external interpolator and ADC delay is 4 clocks. The phase accumulator
keeps 16 fraction bits below the 7-bit word, which resolves 200 ppm (0.2
steps per clock) to better than 0.01 %. The detectors of the timing loop, the
LMS, gain and baseline loops are not built yet. The phase word follows the
programmed phase and frequency.

Budgets
-------

- Clock: 3,125 ps at the ASAP7 slow corner with 50 ps of setup uncertainty
  for phase slewing. Every multiply is 8 to 10 bits wide and has its own
  stage. The single-clock loops are the FDTS selection chain, the radix-4
  add-compare-select and the loop accumulators.
- Area: about 210,000 cells (FDTS 90,000, Viterbi 70,000, equalizer 20,000,
  registers with both table copies 12,000, the rest 18,000) plus four RAM
  macros.
- RAM: 48 bits per clock need one 256-bit access every five clocks.
