# Chilwa-SPS

Chilwa-SPS is a real-time single-pulse search engine for one telescope beam.
It takes 1,024 channels of 8-bit filterbank power, excises RFI, dedisperses
in two subband stages into 1,024 DM trials with sweeps up to 8,192 samples,
searches boxcar widths of 1 to 64 samples and writes clustered candidates to a
host ring in memory and to a low-latency trigger stream. It is written in
SystemVerilog for one 64 MHz clock, with IHP SG13G2 as the reference flow.

```
 s_axis --> chl_ingest --> chl_norm --> chl_ctt ----------+
                                                           | time-major tiles
                                                           v
 APB, irq <--> chl_csr              m_axi <--> chl_mem <---+---- candidate records
                                              |  ^    ^  ^                  ^
                         time-major samples   v  |    |  | stage-1 sums     |
                                          chl_sb1 ----+  |                  |
                                                         v                  |
                                          chl_sb2 --> chl_bxs --> chl_clu --> chl_out --> m_axis_trig
 chl_seq: block descriptors, ring positions and buffer hand-offs for every stage
```

## Features

- AXI4-Stream spectrum input with CRC-16 header check, a 16-slot reorder
  window of eight spectra, duplicate and stale drop, fill markers for missing
  spectra, a pacing clock for input outages, and restart after a long gap or a
  run of stale packets, with one counter per reason.
- Per-channel exponentially weighted mean and variance, updated exactly in
  accumulators with a warm-up step, clip, saturation flag,
  static channel mask, a kurtosis-type tile statistic, a zero-DM impulse test
  and reseeding, with signed 8-bit output.
- A corner turn through 32 skewed banks, double-buffered 1,024 x 32 tiles, with
  tile and spectrum masks applied at readout. A tile whose spectra are all
  masked is passed on without a memory write, so the fills of a restart or an
  outage never hold up the input.
- An AXI4 master (256 bits, 40-bit addresses, 16 reads and 8 writes
  outstanding, bursts of up to 8 beats) serving three rings, with priority
  arbitration and a starvation bound, ID tracking and reordering, error
  responses turned into flagged data, timeout and ID quarantine. A failed
  time-major write zeroes its tile in stage 1, and a failed stage-1 write
  flags the stage-2 samples that read its slot.
- Two-stage subband dedispersion: 64 coarse DMs over 32 subbands on 64 lanes,
  then 16 fine DMs per coarse DM on 32 lanes, 1,024 DM trials with sweeps up to
  8,447 samples, a history start after every restart, and a flag for samples
  whose sweep is mostly masked spectra.
- Boxcars of 1 to 64 samples with robust per-DM statistics from the previous
  block (3-sigma clip, recovery from invalid statistics and noise steps, a mean
  held near zero so that the normalizer's dip after a bright pulse raises no
  false candidate), and a shared pipelined divider for S/N.
- Clustering that follows the dispersion sweep: stage 2 carries the sweep of
  each DM trial to clustering, and a hit joins a cluster when it lies in the
  sweep window of the cluster's peak or near its time range. A cluster is
  carried across a block boundary while its peak moves into each new block,
  a short list of released clusters that never grow absorbs the later sweep
  of a released pulse for as long as its window reaches, a storm veto is
  counted in events per block (opened clusters, narrow hits apart in a DM
  trial and long runs), and an overflow veto.
- A veto span after a storm veto: in the two blocks after a block vetoed for
  a storm, a hit whose boxcar still sums a vetoed spectrum is absorbed before
  it reaches a cluster and is counted (`SPAN`), and the boxcar mean of every
  DM trial whose block still sums vetoed spectra is taken unheld, so the
  baseline follows the residue of the storm. Stage 2 starts a block only once
  clustering has released the block before it, so the boxcar search knows of
  the veto before it forms a statistic of the next block.
- Stage-1 sums built from a failed time-major read are poisoned like a failed
  stage-1 write, so stage 2 flags exactly the samples that read them.
- 32-byte candidate records in a host ring, trigger records on AXI4-Stream,
  and interrupt coalescing by count and time.
- APB4 registers with A/B table banks that switch at a block boundary,
  saturating counters and sticky faults. Every access is answered from
  registers after one wait state, a `TBL_DATA` read after three because its
  request is registered before it reaches a table, and every write is
  registered before its decode, so no path runs from an APB input to an APB
  output.
- RAM wrappers that map arrays over 4,096 bits to the IHP SG13G2 SRAM macros,
  with one-port macros wherever reads and writes take turns: the corner-turn
  halves, both stage double buffers, the table banks and the boxcar tail and
  statistics RAMs.

The downsampling tiers, the first item of the later work, are specified in
`doc/interface.rst` (Downsampling tiers) and built into `chl_top`, so
`CONFIG.TIERS` reads 1. With the tiers enabled in `TIER_CTRL`, the tier unit
`chl_tier` sums 2, 4 or 8 base spectra into tier samples and writes them into
three tier time-major rings with partial-beat writes, and every block is
searched in up to four passes (the base, then tiers 1 to 3), each with
`NUM_COARSE / 2` coarse DMs and `8 NUM_COARSE` DM trials of its own, its own
tables in the A/B banks, its own clustering context and veto span, and tier
records with the tier in flag bits 6:5. The seven top-level tier tests pass
at the reduced size. At full size `make target-rate` passes with every tier
enabled and `make target-tier-latency` passes, while `make target-tier-detect`
finds 28 of the 30 pulses of tier 1 where 29 are needed, and meets its target in
tiers 2 and 3 (Measured results, and Known issues in `doc/design_review.rst`).
With every tier disabled, as after reset, the block behaves as before the tiers.

## Documents

| Document | Contents |
| --- | --- |
| `doc/interface.rst` | Ports, packet and record formats, registers, tables and the algorithm to the bit |
| `doc/architecture.rst` | Microarchitecture of the twelve units |
| `doc/design_review.rst` | Design review findings, the tests that cover them, and the known issues |
| `dv/top/README.rst` | The top-level testbench and its tests |
| `dv/coverage/plan.rst` | The cover points of the test plan and the tests that hit them |
| `formal/README.rst` | The formal proofs, their depths and assumptions |
| `dv/gate/README.rst` | The gate-level tests of the synthesized top |
| `sw/chl_regs.h` | Register header for software |
| `tools/README.rst` | The simulator, synthesis, equivalence and layout tools, and which step each runs |

## Build and test

The test command, which CI runs, is:

```
bash .ci/run
```

It installs the packages that the steps need and runs the six steps of
`make ci` (`make lint test elab coverage formal mutants`) one after another.
It ends with each step's wall time, processor time and count, then the summed
line `N passed, M failed`, and exits non-zero when any step fails. `make ci`
runs the same steps without the installation and the summary.

| Target | What it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the design at the reduced and full sizes |
| `make test` | Unit and top-level tests at the reduced size (256 channels, 8 coarse DMs), in the simulator and in Verilator, each run once; the Verilator runs leave their coverage data |
| `make elab` | Synthesis reads the whole design and refuses latches, combinational loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of the corner-turn map and the tier write map (complete), the memory engine's read and write trackers (bounded at 18 cycles) and its run splitter (bounded at 12 cycles), side by side |
| `make formal-long` | The bounded proof of the whole tier unit with empty tiles (30 cycles, about 44 minutes, outside CI) |
| `make coverage` | Line and branch coverage per RTL file in Verilator against 90%, and every cover point of the test plan hit or waived with its reason, from the data of `make test` (runs that are missing are run), report in `build/coverage/` |
| `make mutants` | The mutation table (`dv/mutants/mutants.txt`) against each unit test |
| `make cycles` | Compute cycles per block of both dedispersion stages at full size |
| `make target-rate`, `make target-rate-base`, `make target-detect`, `make target-latency` | The customer's targets at full size (long runs, outside CI) |
| `make target-restart` | A restart near a block end, with and without the pacing clock, an outage of 770 spectra, a restart followed by a jump over an outage, with and without every tier, and a stream start near a block end with every tier, at the full rate and full size, with no packet lost to overflow (long run, outside CI) |
| `make fill-bound` | The longest jump over an outage that the specification gives for each ring, at full size at its place of least margin with the reference model, and a jump 40 spectra longer, which must overflow (long run, outside CI) |
| `make fill-worst` | 32 spectra above each stated longest jump at the place of least margin, which must lose nothing, and one spectrum more, which must lose (long run, outside CI; `FILL_SIZE=reduced` for 256 channels) |
| `make fill-places`, `make fill-search` | Each stated longest jump at every 16th outage offset and offset 255 after 300 to 1,200 spectra, which must lose nothing, and the search for the smallest longest jump over the same places (runs of several hours, outside CI) |
| `make restart-ring`, `make fill-pairs` | Restarts at every place with the fewest tile slots that the specification gives, and with 8 fewer, which must lose; two jumps at the reset values with the spacing that the specification gives, and half of it, which must lose (long runs, outside CI) |
| `make input-rate` | The shortest sustained spectrum period, the longest burst and the shortest overflowing jump at both sizes, with a memory that never stalls (long run, outside CI) |
| `make restart-rate` | `restart_fill` and `outage_fill` at the shortest spectrum periods that lost no packet, at both sizes (long run, outside CI) |
| `make target-tier-detect`, `make target-tier-latency` | The tier targets at full size: 30 pulses in each tier's DM range with the impairments of `target-detect`, judged by the floating-point model per tier, and the latency of base and tier records; `make target-rate` runs with every tier enabled (long runs, outside CI) |
| `make tier-check-rate`, `make tier-check-detect`, `make tier-check-latency` | Reduced-size tries of the three tier target tests, which show that each runs and checks what it says and give no target figure |
| `make target-bright` | S/N 100 pulses at three DMs and the two storm tests at full size (long run, outside CI) |
| `make target-bright-alpha12` | The S/N 100 pulse of `bright` at `ALPHA_SHIFT` 12 at full size (long run, outside CI) |
| `make synth`, `make synth-reduced`, `make pnr`, `make equiv` | Synthesis at both sizes, unit-by-unit layout, and equivalence of each routed unit with its RTL through the synthesized netlist (outside CI) |
| `make split-equiv`, `make split-equiv-probe` | Each refactored unit (boxcar search, register block, ingest, sequencer, both stage-2 masked-fraction modules) against its RTL before the change, by the equivalence checker and, where it gives no answer, a Yosys miter proved with ABC; the probe target plants one difference per unit and expects a disproof (outside CI, see `formal/README.rst`) |
| `make gate-test`, `make gate-xreset` | The synthesized full-size top passes the register and stream test, and leaves reset from unknown state with every control output known (outside CI) |

Tests run with a fixed seed (`SEED=1`), and you can pass another. Logs are
written to `build/logs/`. The top-level testbench is described in
`dv/top/README.rst` and the reference models in `dv/model/README.rst`. The
simulator, synthesis, layout and equivalence tools, and which step each runs,
are listed in `tools/README.rst`. Test runs that fail on the design as it
stands are listed in `dv/known_failures.txt`, with the known issues in
`doc/design_review.rst`.

The full-size targets run the Verilator model of the testbench by default. With
`TARGET_SIMULATOR=sim` they compile and run the same testbench in the simulator
instead, which at full size runs about 3.5 times as fast and needs no separate
build, for example `make target-tier-latency TARGET_SIMULATOR=sim`. The
simulator starts from its own initial state, where the Verilator model starts
every run with random memory contents.

### Parallel runs

Every parallel step takes its width from `JOBS`, which is the core count that
`nproc` gives unless you set it. `make test` runs the Verilator builds and the
test runs on `JOBS` job slots, longest run first, and each build's compile
jobs take their slots from the same pool, so the machine is never loaded with
more than `JOBS` jobs. A run starts as soon as its model is built, and the
simulator runs start at once. The proof jobs, the coverage runs that `make
test` did not leave and the mutants each run `JOBS` at a time.

### Run time

The whole of `.ci/run` must finish within 30 minutes on 8 cores and take at
most 200 processor minutes (user and system time), so that a 2-core machine
finishes it well inside CI's limit of 120 minutes.

The last `.ci/run` of this tree before the build changes below took 49:30 of
wall time and 348 processor minutes, of which `make test` took 42:52 and 321
processor minutes, so both figures were missed. About 67 of those processor
minutes went to the Verilator builds: about 35 to the 16 unit and model
builds and 32 to the top-level build, whose largest C++ file took one compiler
process about 14 minutes and was the critical path.

The builds now work as follows. No test was dropped, shortened or moved out of
`make test`, and both simulators still run every test.

- Every unit and model testbench is compiled as one C++ file. Split over up to
  136 files, each of which loads a precompiled header of over 100 MB, the same
  model took up to 4.4 times the processor time.
- Each test group of the top-level testbench, and each of the four tier cases,
  runs from an initial block of its own, so that its code is spread over many
  C++ functions.
- The C++ files of the top-level model are compiled in 16 groups.
- The top-level model keeps its line coverage. Built with user coverage alone
  it compiled in 878 processor seconds instead of about 1,054, and its runs
  were a little faster, but on the data of the unit testbenches alone
  `chl_ingest.sv` reaches only 88.2% of its branches after its split, below
  the 90% of the coverage target.

With these changes the top-level build runs 48 compiler processes instead of
296, and its largest C++ file is 1.6 MB instead of 5.8 MB.

Each figure below is the processor time of one build or run made on its own
under `/usr/bin/time` on this 8-core machine, while other work kept its load
between 5 and 44. Before is the tree before each change, or the same tree
without it. Every run gave the same checks before and after, for example
1,367,431 passed and 0 failed in `smoke` and 7,976,197 passed and 0 failed in
`tier_dms`. The four tier cases, each in a block of its own, passed in
Verilator, and `tier_live` passed in the simulator with the same count as in
Verilator.

| Build or run | Make target | Before, s | After, s |
| --- | --- | --- | --- |
| Top-level model | `build/vl/top/sim` | 1,949 | 878 |
| Top-level model, test groups in blocks of their own only | `build/vl/top/sim` | 1,949 | 1,438 |
| 16 unit and model testbenches | `build/vl/<unit>/sim` | about 2,100 | 1,262 |
| `env` testbench | `build/vl/env/sim` | 292 | 67 |
| `clu` testbench | `build/vl/clu/sim` | 204 | 155 |
| `norm` testbench (optimized) | `build/vl/norm/sim` | 118 | 70 |
| `smoke` in Verilator | `run-vl-top-smoke` | 110 | 88 |
| `tier_dms` in Verilator | `run-vl-top-tier_dms` | 402 | 340 |
| `tier_live` in Verilator | `run-vl-top-tier_live` | 297 | 265 |
| `norm` unit test in Verilator | `run-vl-norm` | 14.9 | 14.0 |

The line coverage figures come from `make coverage COV_REPORT_FLAGS=--no-run
COV_TOP_TESTS=` on the data of the unit runs. In that report `chl_tier_map`
is not measured, because it holds only continuous assignments, which line
coverage does not instrument, and it has no exclusion. It is therefore not
measured with the top-level data either.

A `.ci/run` of this tree, in a clean clone with an empty HOME on this 8-core
machine, passed: 696 passed, 0 failed, in 33:38 of wall time and 251.3
processor minutes. `make test` took 29:34 and 234.9 processor minutes, with
162 runs and the two known failures of `storm_impulse`. The other steps took
lint 0.3, elab 0.0, coverage 0.2 (364 passed, 314 cover points, 313 hit and 1
waived), formal 3.7 (19 passed) and mutants 12.1 (149 passed) processor
minutes. Reduced-size simulator runs shared the machine with it for its first
ten minutes. Only documents, the run-time list that orders the runs and
`dv/top/fill_places.py`, which CI does not run, changed after that run. Both
figures of the target are missed, and the known issues list the miss. On two
cores the same processor time would take about 126 minutes, over CI's limit
of 120.

The ten longest runs of that `make test`, in wall and processor seconds:

| Run | Wall s | Processor s |
| --- | --- | --- |
| `build-top` | 362 | 538 |
| `vl-top-tier_dms` | 286 | 285 |
| `vl-top-tier_edge` | 280 | 279 |
| `vl-top-bright_dm` | 276 | 276 |
| `vl-top-tier_wrap` | 247 | 246 |
| `vl-top-tables` | 229 | 229 |
| `vl-top-tier_live` | 215 | 214 |
| `vl-top-span_restart` | 213 | 212 |
| `vl-top-span_reset` | 213 | 213 |
| `vl-top-resync` | 204 | 204 |

Two further changes were measured and not applied. The simulator can keep its
compiled design between runs, which took a run that stops at once from 5.7 to
1.2 processor seconds, so about 4 processor minutes over the top-level runs.
That setting belongs with the simulator's commands in `tools/`. Compiling the
top-level model with `-O2` instead of `-Os` took its C++ compile from 853 to
1,109 processor seconds and `smoke` from 81 to 73, run side by side. Over
about 83 minutes of top-level runs that would save about 4 processor minutes
in all, on a single run's evidence, and it makes the critical path longer, so
the model keeps `-Os`.

The per-step figures below are those that `bash .ci/run` printed at its end for
the tree before the downsampling tiers, run in a clean clone with an empty HOME
on this 8-core machine. A gate-level simulation on two threads shared the
machine for the first five minutes of the run.

| Step | Wall time | Processor time | Result |
| --- | --- | --- | --- |
| `make lint` | 0:16 | 0.3 min | 1 passed, 0 failed |
| `make test` | 22:08 | 140.0 min | 118 passed, 0 failed, 2 known failures |
| `make elab` | 0:01 | 0.0 min | 1 passed, 0 failed |
| `make coverage` | 0:05 | 0.1 min | 306 passed, 0 failed |
| `make formal` | 1:10 | 2.1 min | 11 passed, 0 failed |
| `make mutants` | 1:26 | 3.1 min | 32 passed, 0 failed |
| Whole run, target at most 30 min and 200 processor minutes | 25:06 | 145.6 min | 469 passed, 0 failed |

On two cores that processor time gave an estimate of about 75 minutes, which
was not run. The critical path of that `make test` was the build of the
top-level testbench in Verilator, followed by the longest top-level runs.

Every test runs once in each simulator: the Verilator runs of `make test`
give `make coverage` its data, where they used to run a second time, and
every Verilator model is built once, where it used to be built twice. Nine
stream tests send their quiet lead-in at 140 cycles per spectrum, and the
outage of `outage` is 1,200 spectra, as `dv/top/README.rst` describes. Each of
those ten tests hits every cover point that it hit before (`sweep_ahead` hits
three more), and no RTL line or branch that it reached before is lost, by the
data files of `make test-top` against those of the same tests before the
change.

The ten longest runs before and after. Before is the Verilator run in
`make test JOBS=6` of the tree before this change, on the machine shared with
other work, with its wall seconds. After is the test step of the `.ci/run`
on 8 cores that the per-step table names, with wall and processor seconds.
The five span tests are new. These are the latest figures of single runs in
`make test`, so the top-level Verilator runs without line coverage have no
such figures yet.

| Before | Wall s | After | Wall s | Processor s |
| --- | --- | --- | --- | --- |
| `vl-top-bright_dm` | over 1,200 | `vl-top-bright_dm` | 269 | 237 |
| `vl-top-outage` | 979 | `vl-top-tables` | 229 | 202 |
| `vl-top-stale_run` | 866 | `vl-top-span_restart` | 221 | 195 |
| `vl-top-tables` | 832 | `vl-top-span_reset` | 217 | 194 |
| `vl-top-storm_impulse` | 800 | `vl-top-span_double` | 198 | 175 |
| `vl-top-swap` | 794 | `vl-top-stale_run` | 196 | 172 |
| `vl-top-storm_sigma` | 779 | `vl-top-span_pulse` | 177 | 157 |
| `vl-top-resync` | 771 | `vl-top-s1_read_error` | 166 | 151 |
| `vl-top-wrap` | 719 | `vl-top-storm_impulse` | 160 | 143 |
| `vl-top-vetoes` | 703 | `vl-top-resync` | 156 | 143 |

The wall seconds before were stretched by a load of about 35 on 8 cores.
`outage` itself went from 2,331,582 to 1,392,587 clock cycles with its
shorter outage, and the 40 top-level tests that ran before this change went
from 50.3 to 46.7 million cycles in all.

A new test states its run time in `dv/run_times.txt` (one line per run in
each simulator, wall seconds of `make test`, which writes the times of its
own runs to `build/logs/run_times.txt`), and the suite must stay within both
figures above. A test whose lead-in carries no pulse sends it faster, as
`dv/top/README.rst` describes.

## Release

Version 1.0 of Chilwa-SPS was released with every feature of the
requirements. This tree adds to it: APB accesses answered from registers, a
failed time-major read flagged in stage 2, clustering that follows the
dispersion sweep, a boxcar mean held near zero, the veto span of a storm veto
in clustering with its sweep bound, the downsampling tiers, and fixes to the
corner turn (tiles of fills pass without a memory write), stage 1 (a slow
write response holds only its own run slot), stage 2 (only the beats of a
window are read), the normalizer (a tile of fills passes without a pass over
its channels) and the corner turn and tier unit (an empty tile writes no tier
part of its own). It is not a new release.
The layout and equivalence figures of each unit, and the RTL they were run
on, are in `tools/README.rst`. Misses and open faults are listed under Known
issues in `doc/design_review.rst`.

## Measured results

Each figure names the make target that measured it. The requirements are the
customer's targets and the specification's, at full size (1,024 channels, 64
coarse DMs) unless stated. A figure marked 1.0 was measured at version 1.0 and
not again, and every other figure was measured on the design as it stands.

| Figure | Requirement | Measured | Target |
| --- | --- | --- | --- |
| Full rate at 32.768 µs over 2,048 spectra, read latency 0.5 to 2 µs, half the AXI ready cycles withheld | no overflow, no dropped spectrum | met with every tier disabled, seed 1, in the simulator: `OVERFLOW` 0, `MISSING` 0, no incomplete, duplicate, stale or timed-out spectrum, and 0 mismatches in 11,528,494 reference-model checks (13,426,938 checks in all) | `make target-rate-base TARGET_SIMULATOR=sim` |
| A restart near a block end, with `SPECTRUM_PERIOD` 0 and 2,306, an outage of 770 spectra without the pacing clock, a restart followed by an outage ended by a jump of 976 to 1,003 spectra, the same with every tier and a jump of 600 to 974, and a stream start near a block end with every tier, each at the full rate with the memory of the full-rate target | no packet lost to overflow | met, seed 1, in the simulator: `OVERFLOW` 0 in all six runs (`restart_fill` twice, `outage_fill`, `fill_jump`, `tier_fill_jump`, `tier_fill_start`), each with 0 failed checks | `make target-restart TARGET_SIMULATOR=sim` |
| Longest jump over an outage without the pacing clock that loses no packet at any outage place, at the full rate | stated in the specification | 177, 689, 1,201 and 1,586 spectra for `TM_TILES` 32, 48, 64 and 128, and 1,071 for 64 with every tier, at full size, seed 1, in the simulator. Each lies 32 spectra below a jump that lost no packet at block offset 255, the place of least margin, after 600 and 1,200 spectra: 209, 721, 1,233 and 1,618, where one spectrum more lost a packet, and 1,103 with every tier, which is not the longest there. At each stated jump and place the run with the reference model passed, and a jump 40 spectra longer lost 10 or 11 packets; with every tier on the run at the figure passed and the run beyond is left out (known issues). | `make fill-worst`, `make fill-bound TARGET_SIMULATOR=sim` |
| Restart near a block end without the pacing clock, at the full rate | no packet lost with the fewest tile slots that the specification gives (48 at full size) | met, seed 1, in the simulator: with 48 tile slots none of 36 restarts lost a packet; with 40, 2 of 64 lost 8 packets, and with 32, 37 of 61 lost up to 186. These are runs of the script behind `make restart-ring` on the grids that `dv/top/README.rst` gives, not the target's own grid | `make restart-ring` |
| Two jumps over outages at the reset values, the second as many spectra after the first resume as the first passed | no packet lost | met, seed 1, in the simulator: two jumps of 1,000 lost nothing at 16 places, and the second 500 spectra after the first lost up to 192 packets. Runs of the script behind `make fill-pairs` on the grids that `dv/top/README.rst` gives | `make fill-pairs` |
| Input rate with single-packet spectra and a memory that never stalls | stated in the specification | shortest sustained period 130 cycles per spectrum and longest burst 21 spectra at 256 channels, 1,035 cycles and 20 spectra at 1,024 channels, seed 1 | `make input-rate` |
| Shortest spectrum period at which a restart near a block end, or an outage of 770 spectra, loses no packet, with the memory of the full-rate target | stated in the specification | 151 and 138 cycles at 256 channels, 551 and 509 cycles at 1,024 channels, seed 1; one cycle less lost 1 to 16 packets. At 1,024 channels both lie below the sustained period of 1,035 cycles, so restarts and outages add no limit there (the runs are a few blocks long). At 256 channels a restart still overflows between the sustained 130 cycles and these (known issues) | `make restart-rate` |
| Detection of 100 dispersed pulses of float S/N 10 or more over 64 blocks, with RFI, impulses, loss, duplication and reordering | at least 95 found | met: 97 of 100 found within one DM trial, one width and 5% of the float S/N, seed 1, in the simulator, with 0 mismatches in 92,467,611 reference-model checks. The three misses are width-64 pulses, each with a record two to six DM trials away | `make target-detect TARGET_SIMULATOR=sim` |
| Candidates above 8 sigma matching no pulse, same run | at most 2 | met: 0, and no veto | `make target-detect TARGET_SIMULATOR=sim` |
| Candidate and trigger latency from the pulse's lowest-frequency end | within 1,280 spectra | met: worst 667 spectra over eight pulses, for the 64-sample pulse at S/N 100, seed 1, in the simulator, with 0 mismatches in 37,553,700 reference-model checks | `make target-latency TARGET_SIMULATOR=sim` |
| One candidate for a 64-sample pulse at S/N 100, and no other record in its sweep | one record | not met: the pulse is found once at S/N 99.1, and three records of S/N 6.1 to 6.9 lie in its sweep ahead of it (nine at 1.0), in the same run, which therefore fails | `make target-latency TARGET_SIMULATOR=sim` |
| One candidate for each of three S/N 100 pulses, and a storm veto for a block of three times the noise and for 200 broadband impulses | one record per pulse, one veto per storm | not met for `bright_dm`, met for both storms, seed 1, in the simulator. `bright_dm` finds each pulse once (S/N 67.97, 64.54 and 62.42) with five more records of S/N 6.19 to 6.55 in their sweeps and no veto (14 more at 1.0), with 0 mismatches in 154,562,192 reference-model checks. `storm_sigma` gives one veto, 17 span hits and the S/N 12 pulse at its own DM trial at S/N 10.73 (0 mismatches in 59,197,763 checks), and `storm_impulse` one veto, 234,788 span hits and the pulse at S/N 13.61 (0 mismatches in 59,615,922 checks), neither with an unmatched candidate above S/N 8 | `make target-bright TARGET_SIMULATOR=sim` |
| One candidate for the S/N 100 pulse of `bright` at `ALPHA_SHIFT` 12 | one record | 1.0: not met at full size (25 more records of its sweep); top `bright_alpha12` gives the one record at the reduced size | `make target-bright-alpha12` |
| Stage 1 compute cycles per block | 262,144 | 262,144 (263,013 from start to done, with the table words registered beside the delay multiplier) | `make cycles` |
| Stage 2 compute cycles per block | 262,144 | 262,144 (263,145 from start to done) | `make cycles` |
| Synthesis, slow corner | 64 MHz | met: 667,045 cells (117,011 registers), 34.40 mm², clock met by 0.09 ns on the layout estimate, on the normalizer's lane square. The only port-to-port paths are the three from `rst_n` to `s_axis_tready`, `m_axi_rready` and `m_axi_bready` that `syn/port_paths_allowed.txt` allows as the reset qualification, checked from every input port | `make synth` |
| Stage 1, worst block with every tier (base pass and tier passes 1 to 3, each from start to done) | within the block time of 536,832 cycles | 396,110 cycles (73.8%): 263,013, 66,285, 33,419 and 33,393 | `make cycles` |
| Stage 2, worst block with every tier | within the block time of 536,832 cycles | 478,383 cycles (89.1%): 263,145, 99,146, 66,268 and 49,824 | `make cycles` |
| Full rate over 2,048 spectra with every tier enabled on the default tier tables | no overflow, no dropped spectrum, one pass of every tier per block | met, seed 1, in the simulator: `OVERFLOW` 0, `MISSING` 0, no incomplete, duplicate, stale or timed-out spectrum, 8 passes of each tier for 8 base blocks, and 17,765,527 checks with 0 failed, of which 13,959,027 are the reference model's and its tier checker's | `make target-rate TARGET_SIMULATOR=sim` |
| Tier detection: 30 pulses of float S/N 10 or more in each tier's DM range, with the impairments of `target-detect` | at least 95% found in each tier, at most 2 unmatched candidates above 8 sigma | not met in tier 1, seed 1, in the simulator: 28 of 30 found in tier 1 (29 needed), 29 of 30 in tier 2 and 30 of 30 in tier 3, within one DM trial, one width and 5% of the float S/N, with 1 unmatched candidate above S/N 8 and no veto. The three misses are wide pulses (128 and 256 spectra) found two or three DM trials away at about their float S/N. The run of 344 blocks (185,474,940 cycles) gave 0 mismatches in 611,654,042 checks of the reference model and its tier checker (known issues) | `make target-tier-detect TARGET_SIMULATOR=sim` |
| Latency of base and tier records, with a tier pulse at a block start and at a block end in each tier | within 1,280 spectra | met, seed 1, in the simulator: worst 678 spectra, for the width-64 pulse of tier 3. The seven pulses (one base, two in each tier) each give one record and one trigger, at 447 to 678 spectra after their lowest-frequency end, in their own tier and at their own DM trial, with 0 mismatches in 302,092,646 checks of the reference model and its tier checker. One more record, of S/N 6.01 in base trial 814, lies near no pulse | `make target-tier-latency TARGET_SIMULATOR=sim` |
| Synthesis of clustering with its tier passes, slow corner | 64 MHz | met: 133,902 cells, clock met by 1.65 ns on the layout estimate | `make synth-unit UNIT=clu` |
| Synthesis of stage 1 and of the register block, each in its own unit run, slow corner | 64 MHz with 1 ns to spare | met at full size. Stage 1 (`chl_sb1_unit`): 4.01 ns on the layout estimate (49,363 cells) with its free run slots, whose reduced-size unit run was not repeated. Register block (`chl_csr_unit`): 2.96 ns on the timing of the netlist and 1.20 ns on the layout estimate at full size (79,487 cells), 4.12 and 2.48 ns at the reduced size (68,477 cells) | `make synth-unit UNIT=sb1`, `make synth-unit UNIT=csr`, each also with `SYN_UNIT_PARAMS="NUM_CHANNELS=256 NUM_COARSE=8"` |
| Synthesis at the reduced size, slow corner | 64 MHz | not met: misses by 1.00 ns on the layout estimate (1,214,619 cells, 241,782 registers, 30.19 mm²), from ingest's `head` into the sequencer's `switch_index`; port-to-port paths as at full size (known issues) | `make synth-reduced` |
| Layout of each unit at full size, slow and fast corners | routed, no DRC, no negative slack, hold slack 0.2 ns | met: all twelve units routed with no DRC, worst setup +0.98 ns (`chl_sb2`) and worst hold +0.32 ns (`chl_mem`) over both corners. The normalizer, the register block, the corner turn, the tier unit, the memory engine and the sequencer were laid out again on the RTL as it stands, stage 1 and stage 2 on their latest fixes, and the other four units have not changed since their layout | `make pnr` |
| Equivalence of each routed unit | proved | all twelve routed units proved equal to their RTL through the synthesized netlist (both jobs of `make equiv`), on the same RTL as the layout row | `make equiv` |
| Equivalence of the refactored units with their RTL before the change | proved | proved at the reduced size for all six units: the register block, ingest, the sequencer and both stage-2 masked-fraction modules by the equivalence checker, the boxcar search by the Yosys miter with ABC (`dprove` 1,331 s, `dsec` 223 s) after the checker gave no answer; at full size ingest (990 s) and the register block (1,168 s) by the checker and the boxcar search by the miter (`dsec` 51 s) | `make split-equiv` |
| Synthesized top from unknown state, and one top-level test on it | every control output known after reset, test passes | met on the netlist of `make synth` above: every control output is known in the 256 cycles after reset (`gate-xreset` 1 passed, 0 failed), and `gate-test` passes every register, table, host and memory check (44,910 passed, 0 failed) | `make gate-xreset`, `make gate-test` |
| Line and branch coverage per RTL file | 90% | met on the tree as it stands, on the data of the unit testbenches and all top-level Verilator runs of `make test`: every one of the 50 measured RTL files passes, lines from 94.2% (`chl_mem_addr`) and branches from 92.5% (`chl_norm_lane`) to 100%. Interfaces, packages and assignment-only files are excluded for stated reasons (`dv/coverage/exclusions.txt`) | `make coverage` |
| Cover points of the test plan | every point hit or waived with its reason | 314 points, 313 hit and 1 waived with its reason, on the same data | `make coverage` |
| Mutants caught | 30, at most two waived | 149 of 149 rows passed: 145 killed by their unit tests, `m043` and `m041` proved equivalent (`formal/sb2_clamp`, `formal/seq_gap`), and `m002` and `m028` waived with their reasons (`dv/mutants/mutants.txt`) | `make mutants` |
| Whole CI run on 8 cores | at most 30 min and 200 processor minutes | not met: 33:38 wall and 251.3 processor minutes, 696 passed and 0 failed, in a clean clone with an empty HOME on this 8-core machine (see Run time); 25:06 and 145.6 before the tiers | `.ci/run` |

Per-unit synthesis and layout figures are in `tools/README.rst`.
