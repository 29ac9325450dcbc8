Design review
=============

The architecture plan was reviewed before design work by reviewers who had no
part in it and worked concrete cases through it. A second review of the plan
added five cases, and design work found more. Each fault below was fixed in
the specification or the design, or is listed as a known issue, and each names
the test or run that covers it. Unit tests are ``make run-sim-<unit>`` and
``make run-vl-<unit>``, top-level tests ``make run-sim-top-<test>`` and
``make run-vl-top-<test>``, and all of them run in ``make test``.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 30 8 32 30

   * - Failing case
     - Severity
     - Fix
     - Test or run
   * - A read or write response that never arrives leaves its client waiting
       for ever, so the stages run out of ring space and ingest drops every
       packet.
     - high
     - A burst older than ``MEM_TIMEOUT`` completes to its client as an error,
       its ID is quarantined until the late response is discarded, and with
       every ID quarantined new requests fail at once.
     - Unit ``mem`` (held-back responses, timeouts, every ID quarantined,
       recovery); top ``errors`` (a dropped read response, candidates found
       afterwards).
   * - A stage-2 window that runs past the end of its (d, s) stream is read
       on into the next subband's stream.
     - high
     - Requests name ring, stream and offset, and the memory engine wraps at
       the stream end.
     - Unit ``mem`` (runs across stream ends and 4 KB pages); unit ``sb2``
       (window wrapping in its stream); top ``wrap`` (minimum stage-1 ring,
       pulse across a block boundary at the wrap).
   * - The boxcar search locks up: at start no DM is valid and the clip admits
       nothing, after an all-masked input sigma stays 0, and after a mostly
       masked block false hits flood.
     - high
     - An invalid DM raises no hit and accumulates without the clip, a count
       below the minimum gives no statistics, and a block with too many
       samples outside the clip makes the next one accumulate without it.
     - Unit ``bxs`` (invalid start, all-zero trial, too few samples, noise
       step); top ``masked`` (every channel masked, then unmasked);
       top ``noise_step``; top ``errors`` (SLVERR in a stage-2 window).
   * - A restart or disable in mid-block leaves the block without its
       remaining tiles, and stale memory enters sums after enable.
     - high
     - The block in progress is completed with fills. Stage 1 reads samples
       before the history start as zero, and stage 2 flags samples whose
       sweep reaches before it.
     - Unit ``ingest`` (resync, disable in mid-block); units ``sb1`` and
       ``sb2`` (history start); top ``resync``; every top test starts with
       random memory contents.
   * - Gap fill pushed 1,024 zero samples per missing spectrum through the
       normalizer, so live packets were dropped after a gap.
     - medium
     - A missing spectrum is a one-cycle fill marker that sets its bit in the
       spectrum mask.
     - Unit ``ingest`` (gap longer than the window); top ``gap`` (64-spectrum
       gap in mid-pulse, ``OVERFLOW`` 0).
   * - A cluster that reaches the top DM trial never closes, leaks its slot
       and finally vetoes every block.
     - high
     - Every open cluster closes at the end of the block's scan unless it is
       carried.
     - Unit ``clu`` (pulses in the top trials); top ``topdm``; checker
       assertions that every cluster is closed or parked at the end of the
       scan, and parked only with its peak in the scanned block.
   * - A bright, wide pulse is carried again and again, and its candidate
       leaves after more than 1,280 spectra.
     - high
     - A cluster is carried only while its peak lies in the block just
       scanned, so it leaves at the latest with the block after its peak, and
       a short list of just-closed clusters absorbs the pulse's later hits.
     - Unit ``clu`` (bright wide pulse over three blocks, a carried cluster
       whose peak does not move); top ``bright_alpha12``;
       ``make target-latency`` (worst latency within 1,280 spectra; the
       pieces of the S/N 100 pulse's sweep are listed under the known
       issues).
   * - The reorder RAM had eight slots for an eight-spectrum window, so a
       released spectrum's slot was rewritten while it was being read.
     - high
     - Sixteen slots, indexed by the low four bits of the spectrum index, so
       the window, the spectrum being drained and a packet far ahead never
       share a slot and no modulo is needed.
     - Top ``impair`` (128-channel packets, reordering up to 4 deep, 1% loss,
       ``OVERFLOW`` 0, every sample bit-exact).
   * - Clusters close in mid-scan, so a pulse across a block boundary is
       reported twice, first with a partial S/N and width.
     - high
     - A cluster that closes in mid-scan within ``DELTA_T`` of the block end
       and has not been carried is carried into the next scan.
     - Unit ``clu`` (clusters ending on the carry edge and one sample short of
       it); top ``straddle``.
   * - Gap-filled zeros count as valid samples, shrink sigma and cause false
       candidates.
     - high
     - A dedispersed sample is flagged when more than ``MASK_FRAC / 256`` of
       the spectra in its own stage-2 sweep are masked. A window of a fixed
       512 spectra or more was tried first and could not flag the low-DM
       trials, whose samples come from the gap alone.
     - Unit ``sb2`` (a 240-spectrum gap at the default ``MASK_FRAC``: every
       trial-0 sample made from the gap flagged, a wide trial not flagged;
       fractions just under and over the limit); top ``gap`` and ``outage``.
   * - An input outage holds back the candidate of a pulse that has already
       arrived.
     - high
     - A pacing clock keeps releasing spectra at the programmed spectrum
       period during an outage, so blocks and their candidates keep flowing.
     - Unit ``ingest`` (pacing clock); top ``outage``.
   * - Filling a long gap at once takes far more than one cycle per spectrum
       downstream, so live spectra are dropped after it.
     - medium
     - The pacing clock fills the gap at the spectrum rate while it lasts,
       trailing by the window.
     - Unit ``ingest`` (pacing clock, gap longer than the window); top
       ``gap`` and ``outage`` (``OVERFLOW`` 0).
   * - A DMF or K2 swap mixes old and new DMs in boxcars that span the switch,
       and thresholds of the old bank are used in the new block.
     - medium
     - At a switch block with DMF or K2 changes the boxcar history is flagged
       and no cluster is carried into it. Thresholds are formed at each
       trial's start from the bank of the block that uses them.
     - Units ``seq``, ``sb2``, ``bxs``, ``clu`` and ``csr`` (flushed switch
       block); top ``swap``.
   * - The default tables for DM 1,000 at 131.072 µs need a stage-2 delay of
       7,733 samples in the top subband, above the plan's 8,191 − 511.
     - medium
     - The stage-2 limit is 7,936 samples, which the 31-block window reach
       allows, so the default tables cover DM 0 to 1,000.
     - ``sw/gen_tables.py`` checks every limit; unit ``sb2`` (tables at the
       limits).
   * - At the reduced size stage 2 produces 32 sums every 8 cycles, four
       times what the boxcar search takes.
     - medium
     - The dedispersed stream has back-pressure, and stage 2 stalls on it.
     - Unit ``sb2`` (output stalls); every top test at the reduced size.
   * - With 24 time-major tile slots the corner turn waits while stage 1
       computes a block, so the full rate overflows the window at full size.
     - high
     - The specification requires at least 32 tile slots for the full rate.
     - Full-size run of top ``smoke`` (``OVERFLOW`` 1,536 with 24 slots, 0
       with 32); ``make target-rate``.
   * - A fill at the last spectrum of a tile carries no channel data, so the
       tile statistic of that tile could not be sent.
     - low
     - The normalizer runs such a fill through all channels as flagged.
     - Unit ``norm`` (fills at tile positions 31 and 0).
   * - A two-port macro takes about twice the area of a one-port macro for
       the same bits, and every large array used one. Moving an array to one
       port loses a read or a write wherever both meet on it in one cycle.
     - medium
     - The corner-turn halves, the stage-1 and stage-2 double buffers, the
       K1 and DMF banks and the boxcar tail and statistics RAMs are one-port
       RAMs. The cases where a read and a write could meet (hand-off with the
       last load response or compute read in flight, restart, flush and
       reset in mid-block, the last DM of a block before the first of the
       next, late, failed and timed-out responses, back-pressure in
       mid-trial) were worked for each, and each one-port RAM has an
       assertion that no read and write meet on it. The normalizer state,
       the ingest window, the write staging buffer and the candidate queue
       read and write in one cycle by design and stay two-port.
     - Units ``ctt`` (tiles whose first write meets the other half's last
       read, fill-only tiles, reset in the meet cycle, full size through the
       macros), ``sb1`` and ``sb2`` (memory of 0 to 2 cycles and of 2 µs,
       timed-out runs, back-to-back blocks), ``bxs`` (statistics write on a
       prefetch start, tail read one cycle after a tail write, hit stream
       held off in mid-trial, reset at a tail write, full size through the
       macros), ``csr`` (stage reads at full rate across a swap with refused
       and first accepted writes); ``make cycles``; ``make target-rate``.
   * - A statistics write-back of the boxcar search that meets the prefetch
       of the next trial loses the read, and the trial runs on stale
       statistics.
     - high
     - The write takes the port and the prefetch start waits one cycle.
     - Unit ``bxs`` (158 such meets at seed 1, checked by
       ``state_port_shared``).
   * - A host write to a table bank that meets a stage read of that bank
       gives the port to the stage read and drops the write.
     - low
     - None needed. Stages read the host bank only while a swap is pending,
       when table writes are refused. ``k1_stage_alone`` and
       ``dmf_stage_alone`` assert it.
     - Unit ``csr`` (writes refused during the swap, stage reads checked).
   * - A flop RAM of a depth that is not a power of two, the mask-count
       array of stage 2 and the threshold table could be read past their
       end, which gives X in simulation and any value in a netlist.
     - medium
     - Every such read is bounded and reads zero past the end, and
       ``make elab`` fails on the warning.
     - Unit ``ram`` (depth 100 read past its end); ``make elab``.
   * - A failed time-major write left stage 1 summing memory that was never
       written.
     - high
     - Each block descriptor carries one fault bit per tile, and stage 1
       zeroes a failed tile in all three blocks that read it.
     - Unit ``sb1`` (failed last tile and the two blocks after); top
       ``memfault``.
   * - A failed stage-1 write left stage 2 reading its slot as valid sums.
     - high
     - Stage 1 reports the result of each run, stage 2 keeps a poison bit
       per block slot, coarse DM and subband, and a window that reaches a
       poisoned slot flags its group.
     - Unit ``sb2`` (failed runs at the window edges); tops ``quarantine``
       and ``decerr_writes``.
   * - A storm limit counted in hits vetoed one bright pulse (12,501 hits at
       full size), and the limit raised to avoid that let real storms
       through.
     - medium
     - A storm is counted in events per block, with a reset value of 16:
       hits that open a cluster, narrow hits apart in a DM trial and runs
       split at 224 samples, leaving out hits that continue an event of an
       earlier block.
     - Unit ``clu`` (one past the limit, at the limit, the run split,
       absorbed and carried hits left out); tops ``vetoes``,
       ``storm_sigma``, ``storm_impulse``; ``make target-bright``.
   * - The sweep of a bright pulse keeps raising hits after its cluster has
       closed, further than ``DELTA_T`` from its time range, and opens
       clusters of its own.
     - medium
     - A hit absorbed by a short-list cluster widens that cluster's time
       range.
     - Unit ``clu`` (a sweep 3 to 23 samples into the next block); model
       self-test.
   * - Hold slack after routing was below the 0.2 ns margin in ``chl_sb1``
       and ``chl_sb2``, because hold repair works on estimated wires and
       lost up to 0.24 ns to the routed ones.
     - medium
     - Hold is repaired to 0.5 ns and the layout check fails below 0.2 ns.
     - ``make pnr`` on ``out``, ``seq``, ``mem``, ``ingest``, ``sb1`` and
       ``sb2``.
   * - At the reduced size 64-bit index counters in ingest, the boxcar
       multipliers and accumulators, the stage-2 run test and the
       history-start subtractions of both stages missed the clock by 3 to
       6 ns.
     - high
     - Registered increments with segment carries, carry-save products
       with segmented adds, and a carry-free block-sequence test.
     - ``make synth-reduced``; units ``ingest``, ``bxs``, ``sb1``, ``sb2``.
   * - Counting clusters opened let a storm through: the scattered hits of
       a block with three times the noise join a few clusters that grow as
       boxes in DM and time, so 10 to 12 are opened, fewer than the limit.
     - medium
     - The storm events above, chosen on the hit streams of the top-level
       tests at both sizes (figures in the specification). A vetoed block
       carries no cluster, and the clusters it would carry go to the next
       short list, so the storm does not flood the next block.
     - Unit ``clu``; tops ``storm_sigma`` (veto, no flood),
       ``storm_impulse`` (veto); ``make target-bright``.
   * - The normalizer's update of mean and variance by a right shift rounded
       every step down, so at slow settings the mean settled low and drifted
       coherently over all channels, and quiet blocks gave records.
     - medium
     - Mean and variance are kept in accumulators with 12 more fraction
       bits and updated exactly, with a step that follows the warm-up count.
     - Unit ``norm`` (warm-up steps, a slow channel held within one Q8.8
       step of its mean, ``ALPHA_SHIFT`` 1 and 12); tops ``storm_sigma``
       and ``storm_impulse`` (no record in the quiet blocks).
   * - A bright pulse's sweep runs ahead of it in lower DM trials and rises
       in S/N towards it across blocks, and its pieces were released on
       their own because a cluster was carried at most once.
     - medium
     - A cluster is carried while its peak moves into each new block, and a
       short-list cluster whose sweep reaches the block end stays in the
       list. This is not enough at full size (known issues).
     - Unit ``clu`` (carried over three blocks, released in the block after
       its last peak, short list kept across two block ends, overflow of
       the short list); tops ``bright_alpha12``, ``bright_dm``.
   * - A stale run that restarts the stream took the stale packet's index as
       the newest index, so spectra of the new block were released as fills
       and the next jump completed it with up to 256 fills, tiles, stage-1
       sums and an extra dedispersed block.
     - medium
     - After a stale-run restart the newest index starts at the new head,
       because a stale packet is not counted as seen.
     - Unit ``ingest`` (seven restart phases); top ``stale_run``.
   * - A restart by distance into the slot of a spectrum that the restart
       empties was dropped as overflow when no block was in progress.
     - medium
     - The slot is tested after the window is emptied, the packet replaces
       the slot's contents, and releases wait while it is written.
     - Unit ``ingest``; tops ``restart_start`` and ``restart_start_other``.
   * - The first form of that fix wrote a restart packet over the old
       spectrum before its outcome was known, so a restart packet that ended
       with a length error left the old spectrum marked complete over
       overwritten data.
     - high
     - When such a packet is abandoned, the groups its header names are
       cleared in the slot and released as missing.
     - Unit ``ingest`` (abandoned restart packets over a complete spectrum
       and over every group of its slot).
   * - Checkers were disabled on the current value of ``rst_n`` and
       properties that look back were not guarded on the edge after reset,
       so a reset of one clock edge in mid-traffic raised false failures in
       the simulator (ingest, corner turn, memory engine and the testbench
       memory model).
     - low
     - Every checker and cover module is disabled on the sampled reset, and
       properties that look back start after the edge that follows reset.
     - Top ``reset_pulse`` (resets of one and two clock edges).
   * - The equivalence check of the routed ``chl_sb2`` ended without an
       answer in 30 minutes: its guidance from synthesis leaves 50 compare
       points open on a routed netlist, and the checker's own search for a
       register relation ran out.
     - high
     - ``make equiv`` proves the synthesized netlist against the RTL and
       then the routed netlist against the synthesized one, register by
       register.
     - ``make equiv`` on every unit.
   * - Hold repair after the clock tree stops at its default allowance of
       buffers in every unit, and repair after global routing misjudged the
       wires to SRAM data pins, so the boxcar search ended at 0.12 ns of
       routed hold slack.
     - medium
     - Hold repair is finished after the clock tree with a larger buffer
       allowance (``syn/cts_hold.tcl``).
     - ``make pnr`` on every unit.
   * - The layout check read one worst path over both corners, so hold at
       the slow corner and setup at the fast corner were never checked, and
       a missing figure still passed.
     - low
     - The flow writes the worst setup and hold path of each corner, and
       the check fails on any missing figure, negative setup or hold below
       0.2 ns at either corner.
     - ``make pnr`` on every unit.
   * - The reference model could not see requests that fail at once while
       every ID is quarantined, admitted the stale packet that ends a stale
       run, rejected the old contents of a candidate slot whose write
       failed, treated an unreleased block as in progress at a restart, and
       raised the pacing clock by eight spectra at once.
     - medium
     - The model follows timeouts and quarantine from the ports, keeps ring
       slot contents, and follows the specification on restarts and
       pacing.
     - Model self-test; tops ``memfault``, ``quarantine``,
       ``decerr_writes``, ``timeouts``, ``decerr_reads``, ``stale_run``,
       ``restart_start``, ``paced_release``, ``alpha_limit``.
   * - Top ``memfault`` expected a candidate for a pulse in a block whose
       stage-1 slots were poisoned by writes failing at once under write-ID
       quarantine.
     - low
     - The test takes each pulse's expectation from the faults the model
       predicts, and checks the fault bits of the block's markers, the fault
       flag of a candidate released by the faulted block and a pulse found
       after the quarantine.
     - Top ``memfault``.
   * - The reference model kept the earlier peak on a tie in S/N, where the
       specification keeps the first hit to arrive.
     - low
     - The model follows the specification.
     - Top ``storm_impulse`` (a tie at S/N 65535).
   * - The boxcar checker raised a false failure after a reset that covers
       one clock edge.
     - low
     - The checker is disabled on the sampled reset.
     - ``make run-sim-bxs SEED=7``.
   * - The register read multiplexer ran from ``paddr`` to ``prdata`` without
       a register, so the block had a path from an input port to an output
       port. The ideal-clock report gave -1.06 ns on it at full size, and
       under the block's port constraints of 4 ns in and 4 ns out it cannot
       meet 64 MHz once the top is placed.
     - high
     - ``pready``, ``prdata`` and ``pslverr`` come from registers after one
       wait state, and every write is registered before its decode.
     - Unit ``csr`` (cycles of every access type, an access in the first
       cycle after reset, reset in mid-access); tops ``reset``, ``regs``;
       ``make synth`` (``port_paths.rpt``).
   * - At the reduced size, where the tables are flops, the APB address and
       data reached the write decode of every DMF flop in the access cycle,
       and synthesis missed 64 MHz by 0.52 ns there.
     - medium
     - The host table write (table, bank, address, data and enable) is
       registered before it is decoded.
     - Unit ``csr`` (a read after a write of every table, a write beside a
       stage read and a swap); ``make synth-reduced``.
   * - A stage-1 sum built from a time-major read that failed reached stage 2
       as valid data, and only the block's fault bit showed it.
     - high
     - Stage 1 marks a tile load with a failed beat, and the slots of that
       block for every coarse DM of the subband are poisoned as after a
       failed stage-1 write, so stage 2 flags exactly the samples that read
       them.
     - Units ``sb1``, ``sb2``; top ``s1_read_error`` (SLVERR in mid-pulse,
       the pulse found again four blocks later).
   * - At full size the sweep of an S/N 100 pulse ahead of it, in lower DM
       trials, broke into pieces released as records of their own, because
       the next piece started 30 to 70 samples after the carried cluster
       ended, more than ``DELTA_T``.
     - high
     - Clustering follows the dispersion sweep. Stage 2 carries the sweep of
       each DM trial to clustering, and a hit joins a cluster when its time
       lies in the sweep window of the cluster's peak.
     - Unit ``clu`` (window edges on both sides of the peak); top
       ``sweep_ahead``; ``make target-latency``, ``make target-bright``.
   * - The sweep window alone, anchored on the peak, split a pulse whose hits
       in one DM trial ran without a gap past the window, and the early hits
       of a sweep ahead of a pulse. Top ``bright_alpha12``, which passed
       before, gave three records. The reference model and an independent
       replay of the logged hits agreed with the design, so the rule was at
       fault.
     - high
     - A cluster and a short-list entry also cover a hit that lies within
       ``DELTA_T`` of their time range, as before the sweep window.
     - Unit ``clu`` (hits running past the window without a gap); tops
       ``bright_alpha12``, ``sweep_ahead``.
   * - A short-list entry widened its time range with every hit it absorbed,
       so after a storm of broadband impulses the impulse cluster stayed in
       the list for four blocks and absorbed a real pulse three blocks later.
     - high
     - An entry never grows, and it is kept while its sweep window can still
       reach the next block. An entry from a vetoed block is kept for one
       block only, because its window spans every trial for as long as the
       storm's sweep lasts.
     - Unit ``clu`` (an impulse storm and a later pulse); top
       ``storm_impulse``; ``make target-bright``.
   * - After a pulse of S/N 100 the normalizer's dip moved the boxcar mean of
       the next block by up to 1.3 sigma, mostly inside the clip, and that
       mean lifted every width-64 boxcar of the block after it by up to 6.8
       in S/N. Top ``bright`` gave six extra candidates and ``bright_dm``
       seven and a storm veto. Counting the samples outside the clip on each
       side apart removed only one record and was not kept.
     - high
     - The next mean is the block's mean held to a range from zero to the
       mean in use, widened by a quarter of sigma, so a one-block excursion
       lifts the next block by about 2 in S/N and a mean returning to zero
       is taken at once.
     - Unit ``bxs`` (a dip held, a step followed, the range edges); tops
       ``bright``, ``bright_dm``, ``noise_step``, ``storm_impulse``;
       ``make target-detect``.
   * - Routing took 0.30 ns and 0.41 ns of hold slack from input-port paths
       of stage 2 and the boxcar search repaired to 0.5 ns, which left
       0.1995 ns and 0.09 ns where 0.2 ns are needed. A second router seed
       gave stage 2 the same figure.
     - medium
     - Those two units repair hold to 0.7 ns.
     - ``make pnr PNR_UNITS="sb2 bxs"``.
   * - At the reduced size, where the K1 table is in flops, the decode of
       ``paddr`` reached the enable of every K1 flop through the request of a
       ``TBL_DATA`` read in the first access cycle, and synthesis missed
       64 MHz by 0.39 ns there.
     - medium
     - The table, bank, entry and enable of a ``TBL_DATA`` read are
       registered before they reach any table RAM or flop array, and the read
       takes three wait states.
     - Unit ``csr`` (cycles of every access type, stage reads in each access
       cycle of a read, reset in each access cycle of a read of every kind of
       table); tops ``regs``, ``tables``; ``make synth-reduced``.
   * - The synthesis report of paths from an input port to an output port
       kept one path for each output, so a path from a second input to an
       output already reached from ``rst_n`` would not be listed, and no
       check read the report.
     - medium
     - The paths are reported for each input port on its own, and synthesis
       of the top fails on any path not in the list of allowed port-to-port
       paths, which holds the three reset qualifications with their reason.
     - ``make synth``, ``make synth-reduced``.
   * - After a restart, or when the input resumed after an outage without the
       pacing clock, the corner turn wrote every tile of fills to memory
       before it took the next. Under the loaded memory of the full-rate
       target a tile took about 4,096 cycles, while the reorder window holds
       about 15 spectra. At full size a restart dropped 16 packets and a
       770-spectrum outage 24, and at the reduced size a stream start at
       block offset 232 at one spectrum per 154 cycles dropped 77.
     - high
     - A tile whose 32 spectra are all masked is empty. It takes its tile
       slot but is not written, and stage 1 reads it as zeros without reading
       the ring, as it does a failed tile but without the fault. With no tier
       held it is released in the cycle after its claim.
     - Unit ``ctt`` (fill tiles behind a written tile under a slow memory,
       timed fill tiles, fill tiles with tiers while memory takes no data);
       unit ``seq`` (blocks of fills); tops ``restart_fill``,
       ``outage_fill``; ``make target-restart``; ``make restart-rate``
       (the shortest periods at which a restart or an outage loses no
       packet, known issues).
   * - A stage-1 write response that came after 16 later runs was credited
       to a new run, because run slots were reused in turn. The late run was
       never reported, so its slot was not poisoned after a failure, a bound
       assertion failed, and after 15 such responses stage 1 kept one run in
       flight.
     - high
     - Each run slot has a busy bit, and a new run takes the lowest free
       slot. The corner turn, the output, the tier unit, the stage-2 loads
       and the memory engine were read for the same cause, and none reuses a
       tag while a response for it can still arrive. Stage 2's checker now
       asserts that no tag is reused while a beat of its load is due.
     - Unit ``sb1`` (a response held 3,000 cycles, a burst failed after
       3,000 cycles, three held responses in one pass); tops
       ``s1_late_write``, ``s1_write_timeout``.
   * - Stage 2 read 25 beats for every window, so a window that starts on a
       beat boundary read one beat past its end, and an error on that beat
       flagged all 16 trials of the coarse group.
     - medium
     - Stage 2 requests exactly the beats that hold the window, in the base
       and the tier passes.
     - Unit ``sb2`` (errors after and at the end of aligned windows, base and
       tier 1); top ``s2_window_edge``.
   * - The register block's checker required a stable ``PWDATA`` during the
       wait states of a read, which APB does not ask.
     - low
     - Only writes must hold ``PWDATA``.
     - Unit ``csr`` (reads with ``PWDATA`` changing in every access cycle);
       top ``apb_read_wait``.
   * - The specification stated no input rate, and its overflow rule did not
       hold for single-packet spectra at 40% of the port's beat rate.
     - medium
     - The reorder window states the measured sustained spectrum period and
       the longest burst at each size, and the overflow rule within them.
     - ``make input-rate``.
   * - A tile of fills still cost the normalizer a pass over every channel,
       and its ``NUM_CHANNELS`` ``KURTOSIS`` counts were paced out one per
       cycle, so a jump over about 1,000 spectra took some 15 spectrum times
       to drain at full size. With a restart near a block end and an outage
       ended by a jump of 976 to 1,003 spectra at the reset register values,
       one packet overflowed at the full rate.
     - high
     - A tile whose spectra are all fills leaves the normalizer without a
       pass, as fills of one cycle each, and the register block adds its
       ``NUM_CHANNELS`` ``KURTOSIS`` counts in one step.
     - Unit ``norm`` (tiles of fills in a row, after data and under
       back-pressure, timed against the pipeline's bound); unit ``csr`` (the
       bulk count with an event, at saturation and with the clear); top
       ``fill_jump``; ``make target-restart`` (``fill_jump`` at full size).
   * - With a tier enabled, an empty tile was still read out whole to the
       tier unit, which wrote every tier part of it. At full size a stream
       start near a block end with every tier on lost 1 to 5 packets at the
       full rate, and at the reduced size an outage ended by a jump of 600
       to 974 spectra lost 4 to 6.
     - high
     - The corner turn hands the tier unit one beat for an empty tile. The
       zeros of an empty part go out with the next part of its tier tile
       that holds data, an empty last part after data writes zeros over the
       rest in one sweep, and a tier tile without data is not written and is
       read by stage 1 as zeros without a fault.
     - Unit ``ctt`` (empty tiles with tiers enabled, held and off, whole
       blocks of them, timed); unit ``tier`` (leading, inner, trailing and
       whole empty tier tiles, a failed sweep, the timing of an empty beat);
       unit ``seq`` (empty tier tiles without a fault); unit ``mem``
       (ranged strobes); the ``tier_write`` and ``mem_tier`` proofs; tops
       ``tier_fill_start``, ``tier_fill_jump``; ``make target-restart``.
   * - The specification said that a restart or the jump at the end of an
       outage sends up to two blocks of fills, which is false for a jump
       over more than 512 spectra, and that 32 tile slots sustain the full
       rate, which did not hold for jumps. Every block of fills takes tile
       slots until stage 1 has finished it and a descriptor until stage 2
       has, so at full size with ``TM_TILES`` 32 a jump of about 1,000
       spectra lost 64 of the next 120 packets, and with ``RESYNC_LIMIT``
       raised to 4,221 to 7,972 a jump below it lost 105 of 120 at any ring
       size.
     - medium
     - The Reorder window gives the fills of a restart and of a jump, and the
       longest jump that costs no packet at the full rate for each ring (see
       the next row). ``RESYNC_LIMIT`` must not exceed it with
       ``SPECTRUM_PERIOD`` 0, which the register table and Sequencing repeat,
       and the reset values lie within it. The RTL is not changed for this,
       because the eight descriptors bound the absorbed fills whatever the
       ring size.
     - Tops ``lead_jump`` (32 tile slots) and ``resync_jump`` (128 tile
       slots, ``RESYNC_LIMIT`` raised to the stated figure), each a jump at
       the stated figure; ``make fill-bound`` (every figure of the table and
       a jump 40 spectra above each, which overflows).
   * - The longest-jump figures of the Reorder window were measured at one
       outage place, at a block end after two whole blocks. An outage that
       starts later in its block meets a busier stage 1, and the longest jump
       falls by one for each spectrum later. At 256 channels with 64 tile
       slots, 700 spectra and an outage at offset 188, a jump of the stated
       1,592 lost 6 packets, and at full size with 128 tile slots a jump of
       the stated 1,668 lost 44 at the measured place itself.
     - medium
     - The Reorder window gives the tile-slot and descriptor rules that bound
       a jump, the worst place (an outage at block offset 255), and per ring a
       figure 32 spectra below the longest jump without loss at that place,
       run also at every 16th offset after 300 to 1,200 spectra. The RTL is
       not changed.
     - Tops ``lead_jump`` and ``resync_jump`` (32 and 128 tile slots, the
       stated jump at offset 255) and ``jump_place`` (the reset ring, the
       stated jump at a place drawn from the seed); ``make fill-bound``,
       ``make fill-places``, ``make fill-search``.
   * - With 32 tile slots and ``SPECTRUM_PERIOD`` 0 a restart lost live
       packets at full size: 589 spectra from block offset 139 and a restart
       packet at offset 240 of a block far ahead lost 24 packets, because a
       restart's up to two blocks of fills do not fit beside the blocks in
       flight.
     - medium
     - The Reorder window, Sequencing and the ``TM_TILES`` row give 48 tile
       slots as the fewest for which a restart costs nothing at full size
       with ``SPECTRUM_PERIOD`` 0, and say that 32 tile slots sustain the full
       rate only for a stream without jumps or restarts. The RTL is not
       changed.
     - Top ``restart_ring`` (48 tile slots, a restart near a block end at a
       place drawn from the seed); ``make restart-ring`` (48 tile slots at
       every place, and 40, which loses).
   * - The longest-jump figures did not say that they hold for one jump at a
       time. At the reset values and full size, two jumps of about 1,020
       spectra with 270 to 500 spectra between them lost 102 to 104 of the
       120 packets after the second, because the fills of the first still
       held the stages.
     - low
     - The Reorder window states the spacing that the figures need: the next
       jump or restart at least as many spectra after the previous resume as
       the previous jump passed, or after a silence as long as the spectra
       that it passes take at the full rate.
     - Top ``jump_pair`` (two jumps at the reset values, the second at the
       stated spacing); ``make fill-pairs`` (the stated spacing at every
       place, which loses nothing, and half of it, which loses).

Downsampling tiers
------------------

The tier plan was reviewed by a reviewer who had no part in it and worked
cases through it. Its first version ran each tier once per super-block of 256
tier samples, staggered so that at most one tier pass followed a base block.
Rows T1 to T5 are that review's findings, and rows T6 to T13 were found while
the tiers were specified. Each fix is in the interface specification
(Downsampling tiers). Rows named after a unit (T-sb2-1, T-mem1 and the like)
were found while that unit's tier part was built. A row's test has been run
where the row gives its result, and the tier top-level tests are named in
Tier top-level tests below.

.. list-table::
   :header-rows: 1
   :widths: 6 28 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - T1
     - After a gap of 1,000 spectra the corner turn runs 3 to 5 blocks ahead
       of stage 1 and its tier writes land in tier slots that a pending tier
       pass has still to read (tier 1 at 3 blocks ahead, tier 2 at 5), so the
       pass sums fill zeros or newer samples without a flag.
     - high
     - The corner-turn readout also waits for every tier slot it writes. A
       block's base and tier slots are released together when stage 1 has
       finished all passes of the block, and each tier ring holds at least
       ``16 + (8 / D)(TM_TILES / 8 - 2)`` tier tiles, so the base ring's
       condition binds first.
     - Top ``tier_gap`` (minimum rings, all tiers on, a gap just under the
       resync limit, then a pulse in each tier, bit-exact against the
       reference model). Not yet run.
   * - T2
     - With one pass per super-block, a tier-2 pulse at the start of a
       super-block gives its record about 1,351 spectra after its
       lowest-frequency end and tier 3 about 2,375, against the limit of
       1,280.
     - high
     - Every tier runs on every block over its ``256 / D`` new samples with
       a lead-in of 64 samples. Stage 2 and the boxcar search rise to 89% of
       the block time at 32.768 µs.
     - ``make target-tier-latency`` (a pulse in each tier at the start and
       at the end of a block, full size, against 1,280 spectra). Not yet
       run.
   * - T3
     - The clustering contexts sit in a RAM with no reset. At the first tier
       pass after power-up, or after a tier is disabled and enabled again,
       the restored context holds garbage or stale carried clusters, which
       are released as up to 32 false records or an overflow veto.
     - high
     - Each context has a valid bit in flops and the sequence number of the
       block that resumes it. The bit is cleared at reset, at enable and at
       the tier's enable, and a context that is not valid or is stamped for
       another block is dropped, never released.
     - Tops ``tier_context`` (clustering RAM filled with random data at
       enable, a tier disabled while it carries a cluster and enabled again)
       and ``tier_reset`` (reset in mid-traffic with tiers on), with no
       record without a pulse. Not yet run.
   * - T4
     - A tier tile is written in *D* partial beats from *D* base tiles. A
       failed write of the first part poisons the slot, and the successful
       write of the second clears the poison, so a pass sums stale bytes of
       the tile that held the slot before.
     - medium
     - Poison is kept per tier tile, set by a failed write of any part and
       cleared only by the first partial write of the next tile in the slot.
     - Unit ``mem`` (partial-write poison); top ``tier_poison`` (SLVERR on
       one partial write of a tier-3 tile, the tile read as zero and the
       fault bit set, bit-exact against the model). Not yet run.
   * - T5
     - With one pass per super-block, a restart or disable in mid
       super-block leaves the super-block without its pass, so up to 1,536
       spectra are never searched at tier 3.
     - medium
     - Removed with T2: every tier pass belongs to one block, and a restart
       completes its block with fills.
     - Top ``tier_restart`` (restart in mid-block with a pulse just before it
       in each tier, every pulse found). Not yet run.
   * - T6
     - A tier that is disabled and enabled again while the stream runs reads
       tier tiles and stage-1 sums written before the disable, because the
       plan set a tier's history start only at enable, restart and a DMC or
       K1 swap.
     - high
     - The first block for which a tier is enabled after one in which it was
       not starts the tier's stream: it sets the tier's history start, and
       the statistics in use are not valid for the rest of the super-block.
     - Top ``tier_reenable`` (tier 2 disabled for three blocks and enabled
       again with stale data in its rings, bit-exact against the model). Not
       yet run.
   * - T7
     - A tier stage-1 slot of 256 sums is written by *D* passes, so a later
       pass's write clears the poison of an earlier failed one, as in T4.
       The base poison map covers 64 blocks, while a tier window reaches back
       8,000 tier samples, up to 250 blocks at tier 3.
     - medium
     - Poison is kept per tier stage-1 slot, set by a failed write of any
       pass and cleared only by the pass that next starts the slot, and the
       tier maps are indexed by slot rather than by block.
     - Unit ``sb2`` (failed runs of a later part of a tier-1, tier-2 and
       tier-3 slot, flagged in every pass whose window reads the slot), which
       passes. Top ``tier_poison`` (SLVERR on the second pass of a tier-1
       slot) not yet run.
   * - T8
     - The plan clears a tier's context at a restart, so the clusters that a
       tier carries out of the block completed by the restart are dropped,
       while the base queues its own at the start of the new stream. A tier
       pulse just before a gap over ``RESYNC_LIMIT`` gives no record.
     - medium
     - A context is resumed by the tier's pass of the next block that
       ingest starts, whatever its index. At a block that starts the stream
       its carried clusters are queued with the carried flag, as for the
       base. Reset, enable and the tier's enable still clear the valid bit.
     - Top ``tier_restart`` (a carried tier-1 cluster at the restart
       released once). Not yet run.
   * - T9
     - The plan saves only the tier contexts, so the base pass's carried
       clusters and short list, which stay in the cluster flops, are
       overwritten by the tier passes that follow it.
     - high
     - The base keeps a context of its own across the tier passes.
     - Top ``tier_dms`` (a base pulse at a block end carried over the tier
       passes, one record).
   * - T10
     - The storm measure splits runs at 224 samples, which a tier pass of 32
       to 128 samples never reaches, so a train of broadband impulses in a
       tier pass counts far fewer events than in the base.
     - low
     - In a tier pass the run span is ``224 / D`` tier samples, 7/8 of the
       pass as in the base.
     - Top ``tier_storm`` (200 broadband impulses in block 12 with every
       tier on, bit for bit against the model). The base pass is vetoed once
       and no tier pass is vetoed, because the base veto's span absorbs
       every tier hit of the storm block, so a storm counted in a tier pass
       with its own run span is not reached at the top level (see Known
       issues). Passes in the simulator. Top ``tier_edge`` vetoes tier 1's
       pass of a block for a storm of narrow events while the base and the
       other tiers are not vetoed, bit for bit against the model. Its events
       are narrow hits and opened clusters, so the run span of a tier pass is
       still not reached at the top level.
   * - T11
     - The plan gives the tier stage-2 window as 448 sums and adds deeper
       window buffers. A pass of ``64 + 256 / D`` outputs with a spread of
       128 needs 320, 256 and 224 sums, at most 21 beats, which the 400-sum
       buffers of the base hold. The plan's own read budget counts these
       windows.
     - low
     - The specification gives the window exactly. The SRAM budget drops the
       deeper buffers and adds the tier poison maps of T7.
     - Unit ``sb2`` (tier windows at the largest top delay, clamped tier-2
       tables) and ``make cycles`` with a pass of each tier, which take
       99,145, 66,260 and 49,820 cycles from start to done at full size.
   * - T12
     - The clusters that a tier carries out of its last pass before the tier
       is disabled, or before ``CTRL.ENABLE`` is cleared, are dropped, where
       the base queues its own at the next start.
     - low
     - None. Keeping the context valid across a disable would release
       clusters that T3 must drop after a tier is enabled again. The
       specification states the loss.
     - Top ``tier_context`` (no record from the dropped context). Not yet
       run.
   * - T13
     - The plan's traffic budget is an average. A stage-1 pass of tier 2 or 3
       must load 0.56 or 0.53 read beats per cycle to keep its lanes busy,
       more than the half of the R cycles that the rate target leaves, so
       those passes are bound by memory and stage 1 is estimated to take
       about 83% of the block rather than 73%.
     - medium
     - None yet. The architecture states the estimate, and the rate target
       with all tiers on decides. If stage 1 falls behind, it can run each
       subband's base and tier work together, which brings the load to an
       even 0.21 beats per cycle.
     - ``make target-rate`` with all tiers on (no overflow, no dropped
       spectrum): passes at full size, with 8 passes of each tier for 8
       base blocks, so stage 1 keeps up with every tier at the full rate.
   * - T-bxs1
     - The dedispersed samples of a tier pass carry no restart mark, so the
       boxcar search cannot see a tier's stream start as History start
       defines it.
     - medium
     - The specification (Tier boxcar search) gives the rule as the samples
       show it: the base pass of the block started the base stream, or the
       tier had no pass in the block before.
     - Unit ``bxs``, tier run (tier 2 off for one block, tier 1 off for
       another, a jump in the block index, each in the middle of a
       super-block, bit-exact against the model). Passes in both simulators.
   * - T-bxs2
     - The base holds the mean formed from a vetoed block because the veto is
       not known yet. A tier super-block's statistics are formed at its last
       pass, after a veto of any earlier pass is known, and the rule for them
       was not stated.
     - medium
     - The specification (Tier boxcar search) applies the span to the
       statistics formed at the last pass, with the span known at its start,
       and states when a tier's stream start clears the span.
     - Unit ``bxs``, tier run (base veto of block 4, tier 2 veto of block 8,
       tier 3 veto in the middle of a super-block, means taken unheld and
       held outside the span). Passes in both simulators.
   * - T-bxs3
     - Each DM_END marker stopped the boxcar input for a cycle, 1,536 cycles
       per block over the tier passes, so no tier pass met its share of the
       stage-2 and boxcar budget.
     - low
     - A lead-in sample, which cannot hit, leaves the pipeline beside a
       pending marker.
     - Unit ``bxs``, full-rate run (each tier pass takes one cycle per
       sample). Passes in both simulators.
   * - T-sb2-1
     - The specification gives the sweep of a base trial only, so the sweep
       that a tier trial carries to the boxcar search and clustering was
       open.
     - low
     - A tier trial carries its own sweep in tier samples, formed with the
       tier's DMC and DMF entries and the shared K1 and K2.
     - Unit ``sb2`` (the sweep of every sample of every tier pass against the
       model).
   * - T-sb2-2
     - A tier window runs to ``J + L + 127 - topk``, past the pass's last
       sum whenever ``topk < 128``, as for subband 0 with K2 = 0. At the last
       part of a slot that part of the window lies in the next slot, whose
       poison dates from a write 36 or more slots earlier, so the rule as
       written flags the group for a failure long past.
     - medium
     - Only the sums up to ``J + L - 1`` count for poison. They are the only
       sums that a sample uses.
     - Unit ``sb2`` (stale failures left in the map entry of every later slot
       use, cleared by each slot's first part).
   * - T-mem1
     - The specification gave no place to the tier write clients in the
       memory engine's write order. Behind stage 1, a long stage-1 run holds
       the tier queues full, and the corner turn's readout, which waits for
       room in them, stops while its own writes have the higher priority.
     - low
     - The memory port states the base order and the starvation rule, and
       the tier section puts the tier clients after the corner turn and
       before stage 1.
     - Unit ``mem`` checks every write grant against the order and the
       starvation rule, with all six write clients busy at a starvation
       limit of 12. Passes in both simulators.
   * - T-mem2
     - A first version kept the tier tile poison in the memory engine, 3,072
       flops read by the splitter. The unit did not route (258 DRC
       violations), and the reduced-size top missed the clock by 1.03 ns on
       the read splitter's tile limit.
     - medium
     - The engine keeps no tier poison. A tier burst is acknowledged with its
       outcome, and the tier unit, the sequencer and stage 1 carry the tier
       tile faults as they carry the base ones. The tier ring's base and
       slot counts are selected a stage ahead of the splitter's multiply and
       add.
     - Unit ``mem`` (failed and timed-out tier bursts acknowledged as
       failed), which passes; ``make pnr PNR_UNITS=mem`` routes with no DRC
       violation, 4.51 ns of setup slack and 0.37 ns of hold slack;
       ``make synth-reduced`` has no memory engine path among its 20 worst
       endpoints.
   * - T-mem3
     - With all six write clients busy, every client ahead of stage 1 starves
       again while stage 1 waits, and the fixed order among starving clients
       held stage 1 off for 3,515 cycles at a limit of 12. During a tile's
       readout the corner turn and the three tiers keep the write port busy,
       so stage 1's writes would wait for the whole readout.
     - high
     - Starving write clients are served in rounds, each once in the order
       before any of them again, so a starving request waits for at most one
       run of each other client.
     - Unit ``mem`` checks every grant against the rounds and each client's
       longest wait against ``STARVE_LIMIT`` plus six of the longest runs,
       with all write clients busy at a limit of 12. The longest wait was
       about 200 cycles, with runs of up to 98 cycles.
   * - T-csr1
     - With the tier registers in the register block before the other units
       take tier passes, the specification said that the block has no tier
       registers, and a write of ``TIER_CTRL.ENABLE`` would reach any unit
       that already reads the tier enables, which would start passes that
       the others do not take.
     - medium
     - While ``CONFIG.TIERS`` reads 0 the tier registers, tables and counters
       read and write as specified but have no effect. The register block
       has the parameter ``TIERS_BUILT``, which sets ``CONFIG.TIERS`` and
       gates the tier enables it gives the pipeline.
     - Unit ``csr``: a second register block without the tiers on the same
       bus answers every access of the register tests alike, but for
       ``CONFIG.TIERS``, and never enables a tier. Passes in both
       simulators.
   * - T-csr2
     - The base swap notes are set by a write of any DMC or DMF entry, so a
       write of tier tables alone would move the base history start or
       flush the base pass, and the sequencer could not tell a K1 write
       from a base DMC write when it sets a tier's history start.
     - medium
     - The register block keeps the notes per pass tier. The base notes are
       set by K1 or the base DMC and by K2 or the base DMF, those of tier
       *k* by K1 or tier *k*'s DMC and by K2 or tier *k*'s DMF, and all are
       handed over with the swap request.
     - Unit ``csr``: the notes of a swap after single writes of each table
       and tier, and of a swap without writes. Passes in both simulators.
   * - T-seq1
     - Read as written, "a block's base and tier slots are released
       together" frees the tier tiles of block *N* - 2 at the end of block
       *N*. The tier-1 pass of block *N* + 1 still reads the tier tiles of
       block *N* - 3, so the corner turn could overwrite them first.
     - high
     - The specification names the slots: at the end of block *N* the base
       slots of block *N* - 2 and the tier slots of block ``N - 2D``. Only the
       first part of a tier tile needs a free tier slot.
     - Unit ``seq``: tile space checked against the model on every cycle,
       each tier slot's last reader checked at each claim, tier 1 given
       ``16 + 8 / D`` slots so that claims wait for it.
   * - T-seq2
     - With one clustering release per pass, the block-level hold of
       stage 2 and the idle count treat every release as a block, so
       ``STATUS.IDLE`` and the end of ``SWAP_BUSY`` come while tier passes of
       a block are still in stage 2 or clustering.
     - medium
     - Sequencing states the rule per pass. The sequencer holds stage 2 until
       the previous pass is released and counts a block released with the
       release of its last pass.
     - Unit ``seq``: idle and ``swap_busy`` against the model on every cycle,
       one release per pass.
   * - T-seq3
     - A stage-1 memory error of the base pass set the block's fault bit,
       which every tier pass of the block copies, so tier records were
       flagged for errors in base sums that no tier pass reads.
     - low
     - Stage-1 memory errors are kept per pass. Tier memory errors states
       which faults a tier pass carries.
     - Unit ``seq``: random stage-1 faults on every pass, each pass's
       descriptor checked at stage 2.
   * - T-out1
     - Tier records placed the tier at bits 29:28 of trigger beat 1, but the
       flags byte occupies bits 31:24, so flag bits 6:5 are bits 30:29.
     - low
     - The specification gives bits 30:29. The output copies the flags byte
       unchanged.
     - Unit ``out``, phase ``tiers`` (records of every pass, trigger beats
       against the model).
   * - T-clu1
     - A tier context whose valid bit is cleared when the tier is enabled
       would be lost when ``TIER_CTRL.ENABLE`` is cleared and set again
       between two block starts, where Tier requests that meet keeps it.
     - low
     - Clustering sees a tier's enable only as its passes. A context saved
       in a block is stamped for the next block, and a base pass start clears
       every context stamped for another one, so a tier that had no pass in
       the block before always starts with its context dropped. Only a rise
       of ``CTRL.ENABLE`` and reset clear the bits directly.
     - Unit ``clu``, tier blocks 1 and 2 (tier 2 off for one block, its
       carried cluster releases nothing). Passes in both simulators.
   * - T-clu2
     - A context stamped with the index of the block that resumes it never
       matches at a restart, whose index jumps, so the clusters carried into
       it could not be queued as Tier clustering requires.
     - medium
     - The stamp is a sequence number of blocks, counted at each base pass
       start, as the specification states.
     - Unit ``clu``, tier block 4 (restart with tier 1 carrying, queued with
       the carried flag at the tier's previous first sample). Passes in both
       simulators.
   * - T-clu3
     - A base storm veto sets the tier spans after the base pass, ahead of
       the tier passes of the same block, and the tier's stream may start in
       that block. Which passes absorb was open.
     - low
     - The span ends at the tier's last sample of the block, the tier's pass
       of that block is its first absorbing pass, and the tier's own stream
       start in that block keeps the span, as the boxcar search does.
     - Unit ``clu``, tier blocks 8 to 10 (tier 3 starting its stream in the
       storm block, tier 2 after it). Passes in both simulators.
   * - T-clu4
     - With every tier on, ``make run-sim-top-tier_dms`` and
       ``make run-sim-top-tier_wrap`` failed the clustering assertion
       ``dm_end_closes_passed`` once and then ``queue_bound`` on every cycle.
       A base pass that reopens its carried clusters after a tier pass can
       start with the DM_END of trial 0. Clustering took that marker in the
       cycle in which the compare is redone after the block start, so it used
       DM terms formed against the slots of the tier pass before the context
       swap. Slots restored from a context row never written are unknown in
       the simulator, and the close mask, the push and the queue level became
       unknown with them. A DM_END of trial 0 closes no cluster whatever the
       terms, so with known RAM contents the fault changes no record.
     - medium
     - The RTL was wrong and the checker's rule was right. A marker now waits
       for the refreshed compare, as a hit already did. The checker tests the
       DM_END rule in the cycle the marker is taken, and a new assertion
       (``stale_record_held``) requires a record whose compare predates the
       block start to be held unchanged for that cycle.
     - Unit ``clu``, two blocks ahead of the tier blocks, run before any
       context row is written (a base cluster carried over a tier 3 pass with
       no hits, reopened in a base pass with trial 0 empty, one record). On
       the RTL before the fix it fails in the simulator as the top level did,
       and the new assertion fails on the existing base blocks in both
       simulators. With the fix the unit passes in both simulators, and both
       top-level runs pass at seed 1 in the simulator. Neither top-level run
       was made in Verilator. Mutants ``m230`` and ``m231`` are killed.
   * - T-ctt1
     - With a tier enabled the block stopped at the first tile. The corner
       turn asked for one write run of ``NUM_CHANNELS`` beats per tile and
       moved its output buffer on only when the base write and the tier unit
       had both taken a beat. Once a tier queue held 16 lines the readout
       waited for it, the run waited for the readout, and the tier burst that
       would empty the queue waited for the run, because the memory engine
       grants no other write run while one is open.
     - high
     - The corner turn writes runs of one burst (8 beats) and requests a run
       only when all its beats are in the output buffer. The buffer holds 16
       beats and has a read pointer per side, and an entry is freed once both
       sides have passed it. The acknowledgements of a tile's runs add up to
       ``NUM_CHANNELS`` beats under the tile's tag. The checker asserts that
       a run's beats follow its request with no gap and that neither side
       reads an empty buffer or writes a full one.
     - Unit ``ctt``, with an engine model that grants no tier burst while a
       run is open, a tier queue of 16 lines that asks for bursts of 8, and
       stretches in which the tier side withholds ready until a base burst is
       written. The first version stops there at the cycle watchdog with no
       tile done, and the fix passes in both simulators. Mutants ``m260`` to
       ``m264`` are killed.
   * - T-sb1-1
     - Stage 1 reported every run of a tier pass under the number of the base
       block less one, while stage 2 files a tier report under the tier's
       slot use, so a failed tier stage-1 write would poison another slot
       use and leave unflagged the samples whose windows read the failed
       slot.
     - high
     - Stage 1 numbers each tier's slot uses from 0 after reset, one for each
       pass that starts a slot (part 0), and reports a tier run under its
       pass's slot use. Base blocks are numbered by base passes as before.
     - Unit ``sb1``: every run report of the tier passes, failed writes
       among them, is checked against a count of slot uses that the
       testbench keeps from its own descriptors. The design before the fix
       fails 13 checks there, and the fix passes in both simulators.
   * - T-seq4
     - The sequencer delays a storm release by a cycle before it sets the
       boxcar search's span with the pass's first index, but the span's tier
       came straight from clustering, whose release tier may move on in that
       cycle.
     - low
     - The sequencer takes the tier with the index at the release and passes
       both to the boxcar search in the same cycle.
     - Unit ``seq`` (the tier of each storm release, random releases over
       tier passes) and the sequencer checker's ``span_tier_follows_release``.
       Passes in both simulators.
   * - T-top1
     - In ``tier_slverr`` the failed tier-3 burst is the first partial write
       of the tier-3 tile of block 1280. The tier unit reports that tile as
       failed, and the tier-3 pass of block 1280 zeroes the tile and carries
       the memory fault, as the reference model expects. The tier-3 passes of
       blocks 1536 to 3328 also read the tile in their stage-1 window and zero
       it, but carry no fault, while the reference model sets the fault on
       every pass whose window reaches a poisoned tier tile. The run ends with
       49,672 mismatches, all of them on the fault bit.
     - low
     - None in the RTL, because no fault is lost or given to another block.
       The design follows Tier memory errors, under which a tier pass carries
       the failed writes of its block's own tier tiles only, as a base pass
       carries only its own block's failed tiles. The paragraph's first
       sentence could also be read as faulting every pass whose window
       reaches the tile, which is what the reference model did. The
       specification now says that only the pass of the block that holds the
       tile carries the fault, and the model follows it.
     - Unit ``seq`` fails the tier-3 tile of block 14 and checks that the
       tier-3 pass of block 14 carries the fault and tile bit 0 at both
       stages while that of block 15 carries none. Unit ``tier`` fails the
       first tier-3 burst of block 6 and checks that exactly that tile is
       reported failed. Both pass in both simulators. On a copy of the
       sequencer that also gives a tier pass the tier faults of the block
       before it, the ``seq`` case fails. Mutants ``m235`` to ``m239`` are
       killed. ``tier_slverr`` passes with the model so changed.

The reviewer checked and found to hold: the tier tile and byte map, trial
numbering and table sizes, tier noise within √2 of the base, the group spread
of 512 tier trials within 128, no pass that mixes two banks, and the 36-slot
tier stage-1 rings with the lead-in.

**Tier top-level tests.** Five top-level tests run the tiers at the reduced
size, bit for bit against the tier checker of the reference model, and
check every record's tier fields (see the testbench's guide). They stand for
the top-level tests that the rows name. ``tier_wrap`` covers T1 (the
smallest tier rings for a base ring of 32 tiles, all tiers on, a gap of
1,000 spectra and a pulse in each tier across its ring wrap). ``tier_live``
covers T3 (a tier disabled while it carries a cluster and enabled again, a
reset in mid-traffic with all tiers on and a run without pulses after it,
and in Verilator a clustering RAM of random contents at the first enable),
T6 and T12. ``tier_slverr`` covers the top-level parts of T4 (SLVERR on one
tier-3 burst) and T7 (SLVERR on the tier-1 stage-1 write of the second pass
of a slot). ``tier_dms`` covers T5 and T8 (a pulse in each tier just before
a restart in mid-block, each released once) and T9 (a base pulse carried
over the tier passes, one record). ``tier_storm`` and ``tier_edge`` cover
T10 and V2. T2 is the full-size run ``make target-tier-latency``, which
passes in the simulator (see Known issues).

The tier cases that the tests must hold are listed below with the test that
holds each. The results of the runs are given in Known issues.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Test
   * - A pulse at the low, middle and top DM of each tier
     - ``tier_dms``: trials 1, 32 and 62 of every tier, and trial 0 of
       tiers 1 and 2 as boundary pulses. Trial 63 of tier 1 is trial 0 of
       tier 2. ``tier_edge``: trial 63 of tier 2 in block 12, before tier 3
       forms any statistics, and trial 63 of tier 3 in block 24.
   * - A pulse at a tier boundary
     - ``tier_dms``: trial 0 of tier 2 (the top of tier 1) in block 14 and
       trial 0 of tier 1 (the top of the base) in block 13, each found in
       either tier.
   * - A pulse straddling a block boundary and a tier ring wrap
     - ``tier_wrap``: one pulse per tier centred on the block start where
       its ring wraps. ``tier_dms`` (base pulse across the end of block 9)
       and ``tier_live`` (tier-1 pulse at the end of block 10) straddle a
       block boundary without a wrap.
   * - T1 ``tier_gap``
     - ``tier_wrap``
   * - T2 ``make target-tier-latency``
     - None. It is a full-size run and has not been run.
   * - T3 ``tier_context`` and ``tier_reset``
     - ``tier_live``. The random clustering RAM is met in Verilator only.
   * - T4 ``tier_poison`` and unit ``mem``
     - ``tier_slverr`` (one failed tier-3 burst). The unit ``mem`` part is
       not held, because the memory engine keeps no tier poison (see Known
       issues).
   * - T5 ``tier_restart``
     - ``tier_dms``
   * - A swap of tier tables while running
     - ``tier_live`` (tier 1 thresholds, tier 2 DMF and tier 3 DMC, block 9)
   * - A tier enabled and disabled while running
     - ``tier_live``: tier 3 enabled for block 1 only and again from block 4,
       tier 2 cleared and set within block 5, tier 1 off for blocks 11 and 12
   * - SLVERR during a tier stage-2 window load
     - ``tier_slverr`` (tier 1's coarse-group-0 window read of block 8)
   * - A broadband impulse storm with every tier on
     - ``tier_storm`` (block 12, tiers 1 and 2 absorb) and ``tier_edge``
       (block 25, tier 3 absorbs on valid statistics)
   * - A tier pass vetoed for its own storm, its base pass not
     - ``tier_edge``: six narrow tier-1 pulses in block 9

Veto span
---------

The veto span was reviewed as a change of the plan by a reviewer who had no
part in it. Its first version absorbed span hits only after the cluster
compare, for the whole sweep reach, on storm and overflow vetoes, and in the
base pass only. Rows V1 to V4 are that review's findings, and V5 and V6 were
settled when the span was specified (Clustering, Veto span, and Boxcar
search, After a storm veto, in the interface specification). V7 was found
later by the top-level test ``span_double``, and V8 by ``make target-bright``
at full size.

.. list-table::
   :header-rows: 1
   :widths: 6 28 8 30 28

   * - #
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - V1
     - An S/N 12 pulse in trial *p* one block after a storm opens a cluster,
       and the storm's plateau in the trials above it lies in the cluster's
       window. Its hits join the cluster, one of them becomes the peak at
       about S/N 80, and its runs count as events, so the block is vetoed
       again and the pulse is lost.
     - high
     - The span test comes before the cluster and short-list compares, and a
       span hit never joins, opens or peaks a cluster and counts no event.
     - Unit ``clu`` (a pulse just past the span under a brighter plateau, span
       hits beside an open cluster, a narrow span hit in a block one event
       past the storm limit); top ``storm_impulse``; ``make target-bright``.
   * - V2
     - A base storm veto leaves the tier passes unprotected, and a tier span
       with the whole sweep reach would blind a tier for 31 to 124 blocks.
     - high
     - A base storm veto sets the span of every enabled tier. Each tier
       absorbs in its first two passes after it, and later only in trials
       whose sweep is under ``SPAN_SWEEP`` tier samples, as row V8 gives for
       the base (Tier clustering).
     - Top ``tier_storm``: the base storm veto of block 12 sets the span of
       tiers 1 and 2, whose passes of blocks 12 and 13 absorb all 23,151 of
       their hits, tier 2's pass of block 14 absorbs the 3,546 hits of the
       plateau by the sweep bound, and no tier pass is vetoed. Tier 3 has no
       valid statistics before block 24 and raises no hit. The test first
       failed on the reference model, which left out the sweep bound of a
       tier span and expected a veto of tier 2's pass of block 14. The model
       now follows Tier clustering, and the test passes in the simulator
       (4,042,781 checks).
   * - V3
     - With the whole sweep reach, one veto blinds each trial for about 16
       blocks at full size, and the held boxcar mean never follows the
       plateau, so the span could not be shorter.
     - high
     - The span absorbs in the two blocks after the veto only, the boxcar
       mean of a trial whose block reaches a vetoed spectrum is taken
       unheld, and an overflow veto sets no span.
     - Unit ``clu`` (the third block absorbs only in trials with a sweep
       below the bound of row V8, overflow vetoes with and without a span); unit ``bxs`` (the unheld mean on both sides of
       ``I - S(d) <= E``); tops ``storm_impulse``, ``span_double``,
       ``span_overflow``; ``make target-bright``.
   * - V4
     - The bound ``t - S(d) <= E + w + DELTA_T`` absorbs a width-8 pulse whose
       base is ``E + 20`` although its boxcar holds no vetoed spectrum.
     - low
     - A hit is a span hit when ``i - S(d) - w + 1 <= E``.
     - Unit ``clu`` (both sides of the bound for widths 8, 32 and 64); top
       ``span_pulse``.
   * - V5
     - The plan leaves open from which block the unheld mean applies. The
       veto of block *N* is decided after the boxcar search has formed every
       statistic of block *N*, and at full rate stage 2 may already be in
       block *N* + 1, so the rule would depend on timing and no model could
       follow it bit for bit.
     - medium
     - Stage 2 starts block *N* + 1 only after clustering has released block
       *N* (58 to 65 cycles after stage 2 ends a block at the reduced size),
       so the span is known from block *N* + 1 on. The statistics formed
       from the vetoed block itself are held as before.
     - Unit ``seq`` (no block offered to stage 2 before the release of the
       block before it); the sequencer checker; ``make cycles``.
   * - V6
     - A restart or a reset after a storm veto would leave a span that
       absorbs hits of an unrelated stream.
     - medium
     - A block that starts the stream, and reset, clear the span in
       clustering and in the boxcar search. The plan also cleared it at
       every enable and restart. An enable or a restart whose first block
       follows the previous one without a gap keeps it, because the series
       still sum the vetoed spectra.
     - Unit ``clu`` (a stream start clearing the span); unit ``bxs`` (stream
       start, reset); tops ``span_restart``, ``span_reset``.
   * - V7
     - A noise-step block *N* is vetoed for a storm, and block *N* + 1, an
       absorbing block, holds a dense storm of broadband impulses. Its hits
       whose boxcars reach back into block *N* are span hits (``SPAN``
       21,808 at seed 1). Because span hits were hidden from the event
       tracking, each trial's run was measured from its first hit past the
       span, stayed under the run span, and never split. Block *N* + 1 was
       not vetoed and released a candidate of S/N 191 at DM trial 70, width
       64, with 12,202 hits over DM trials 0 to 127.
     - high
     - A span hit starts or extends the run of its trial, and a later hit
       that is not a span hit splits the run as usual, measured from its
       first hit. A span hit is still never an event, and it is not
       followed for narrow hits.
     - Unit ``clu`` (a run of span hits split by a taken hit 238 samples
       after its first span hit, one event past the storm limit); top
       ``span_double``.
   * - V8
     - At full size, after 200 broadband impulses (``storm_impulse``), the
       third block after the storm raised 17,168 hits and was vetoed as a
       storm again, so the S/N 12 pulse placed in it was lost. The plateau
       that the impulses leave in a trial rises until ``E + S(d)``, by more
       per block the shorter the sweep, and the mean taken unheld from the
       block before lags it by one block. At seed 1 every hit of that block
       lay in DM trials 93 to 226 (sweeps of 718 to 1,748 samples), of
       width 64 and S/N up to 33.8, apart from the check pulse's own hits
       in trials 337 to 344 (S/N 13.6 at trial 341, sweep 2,636). The fourth
       block raised hits in trials 128 to 220 only.
     - high
     - Past the two absorbing blocks, a trial whose sweep is shorter than ten
       blocks (``S(d) < 2560``) still absorbs every hit whose boxcar holds a
       vetoed spectrum, for the rest of its sweep. Trials with a longer sweep
       absorb in the two absorbing blocks only, so the pulse three blocks
       after the storm in trial 341 (sweep 2,636) is searched as before.
     - Unit ``clu`` (the third block after a veto with trials just below and
       on the sweep bound, and a short-sweep trial on both sides of the
       span end; a short-sweep trial of the third block in both spans); the
       span checker; the cluster replay of the full-size ``storm_impulse``
       hit stream; ``make target-bright`` (``storm_impulse`` and
       ``storm_sigma``, one veto each and the pulse found).

Known issues
------------

Each line below is a test that fails, a target that is missed, a check that
could not be run or a weakness found by reasoning, with its reason. Test runs
that fail stay in ``make test`` and are listed in ``dv/known_failures.txt``.

* ``make target-latency TARGET_SIMULATOR=sim``, run on the RTL as it stands,
  finds the 64-sample pulse of S/N 100 once, at S/N 99.1, and its worst
  latency is 667 spectra, but three records of S/N 6.1 to 6.9 in lower DM
  trials of its sweep, 1,300 to 1,700 spectra ahead of it, are released on
  their own, so the run fails on them alone. The reference model agreed on
  every one of 37,553,700 checks. Version 1.0 released nine such records.
  Two attempts were made (the sweep window, then the sweep window with the
  time range), and the miss stays listed with this figure. No storm veto
  occurs in this run, so the sweep bound of the veto span (row V8) cannot
  change it.

* Top ``storm_impulse`` fails at seed 1 in both simulators, with and without
  the veto span: the S/N 12 pulse of width 8 in DM trial 42, three blocks
  after the storm, is found once at DM trial 40 (S/N 13.05), and the test
  requires one trial. The float model gives it S/N 12.78 and also counts it
  as a miss. The trials 40 to 44 differ by less than half the pulse width in
  sweep, so noise picks the peak among them. At the reduced size the
  impulses raise no hit after their own block, so the span absorbs nothing
  there, and ``SPAN`` stays 0.

* A storm of two consecutive blocks of impulses is vetoed only in its first
  block at the reduced size. The first block leaves most trials of the
  second without valid statistics, because nearly every sample lies outside
  the clip, so the second raises no hit. ``span_double`` therefore puts a
  noise step before the impulses.

* ``make target-bright TARGET_SIMULATOR=sim``, run on the RTL as it stands
  with each test in a run of its own, misses its target for ``bright_dm``
  only. ``bright_dm`` finds each S/N 100 pulse once (S/N 67.97, 64.54 and
  62.42) with five more records of S/N 6.19 to 6.55 in their sweeps and no
  veto, and the reference model agreed on every one of 154,562,192 checks.
  The test therefore fails on its count of 3 records. ``storm_impulse``
  passes with one veto, 234,788 span hits (``SPAN``, equal to the count on
  the hit stream) and the S/N 12 pulse found at its own DM trial 341 at
  S/N 13.61, and ``storm_sigma`` with one veto (197 hits), 17 span hits and
  the pulse at S/N 10.73. Neither gives a candidate above S/N 8 that matches
  no pulse, and the reference model agreed on every one of 59,615,922 and
  59,197,763 checks. The floating-point model takes the storm vetoes from
  the reference model's list, so it does not decide the veto itself.

* The sweep bound of the veto span, 2,560 samples, is set from the plateau
  of ``storm_impulse`` at full size, whose hits after the absorbing blocks
  lay in trials with sweeps of 1,748 samples or less. A pulse up to ten
  blocks after a storm, in a trial with a shorter sweep, is absorbed when
  its boxcar holds a vetoed spectrum, so the check pulse of row V3 is only
  found in trials with a sweep of ten blocks or more. A stronger storm leaves
  a plateau that rises faster, and trials with longer sweeps could then
  still raise hits after the absorbing blocks. No register sets the bound.
  At the reduced size every sweep is below the bound (1,003 samples at
  most), so every trial absorbs for its whole sweep, at most four blocks.

* Span hits are followed for the runs of their trial (row V7). A real pulse
  just past the span, in a trial whose span hits run up to it within
  ``DELTA_T`` and began 224 samples or more before it, therefore counts one
  run-split event in that trial. Where many trials do this, an absorbing
  block that holds a real pulse could be vetoed. The unit case of a pulse
  just past the span under a plateau, ``span_pulse`` and ``span_double``
  find their pulses, but no full-size run has checked it.

* At ``ALPHA_SHIFT`` 12, a block with three times the input noise from a
  block start gave 15 to 21 candidates and only 6 storm events, so it was
  not vetoed (top ``noise_step`` run at that setting). At the reset value
  the normalizer follows the step and the test passes.

* Width-64 boxcars on the sweep of an S/N 12 pulse can be pushed over S/N 6
  by noise and give extra records. At ``ALPHA_SHIFT`` 12 they filled the
  4-record ring of top ``smoke`` at seed 1, and 9 of 25 seeds gave such
  records (1 of 15 at 6). The reference model and the floating-point model
  give the same records, and pulse-free runs of 60 blocks give no record
  (``probe_smoke``). Smoke runs at seed 1 in ``make test``, where it passes.

* At 256 channels a restart near a block end still overflows at spectrum
  periods between the sustained 130 cycles and 151 cycles, and an outage of
  770 spectra between 130 and 138 cycles (``make restart-rate``). At 1,024
  channels both limits lie below the sustained period.

* Without the pacing clock, a jump longer than the figure that the Reorder
  window gives for the ring in use loses live packets, whatever
  ``RESYNC_LIMIT`` allows, and so do a restart with fewer than 48 tile slots
  at full size and a jump that follows the previous one sooner than the
  spacing that the Reorder window gives. The eight sequencer descriptors hold
  the absorbed fills to 1,618 spectra at full size at the worst place, even
  with 128 tile slots, so a ``RESYNC_LIMIT`` of several thousand spectra is
  not usable without the pacing clock. Skipping blocks of fills in the
  stages, or more descriptors, would lift this. Neither is done.

* The longest-jump figures were measured at seed 1 only, at offset 255 and on
  grids of every 16th offset, and a restart after a jump was not run. The
  32-spectrum margin of each figure is meant to cover other seeds of the
  memory, whose latency can move a boundary by a spectrum, and the places
  that were not run. With every tier on at full size the longest jump was
  not searched: the figure of 1,071 lies 32 below a jump of 1,103 that lost
  nothing at offset 255, a jump of 1,111 also lost nothing there, and
  ``make fill-bound`` leaves out its run beyond the figure.

* With every tier on, the longest jump at offset 255 falls as the stream
  goes on, although the tier passes repeat every eight blocks. At 256
  channels a jump of 1,303 lost nothing after 300 to 2,092 spectra, and lost
  5 and 7 packets after 3,628 and 4,140. The stated 1,271 lost nothing after
  4,140, 6,188 and 8,236 spectra. Longer streams were not run, whether the
  fall stops was not determined, and at full size no stream longer than
  2,092 spectra was run with every tier on.

* With every tier on, two jumps of 1,000 spectra at 64 tile slots, the
  second 200 to 700 spectra after the first resume (sooner than the stated
  spacing), lost 586 to 742 packets at full size, and the count check of
  ``fill_place +count_overflow`` failed: ``MISSING`` was 167 to 422 below
  the fills plus ``OVERFLOW`` (``+tiers +live=600 +start_offset=168
  +jump=1000 +second_live=200 +second_jump=1000 +resync_limit=1024``). The
  cause was not looked into, and a single jump of 1,000 at that place with
  every tier on was not run.

* A cluster carried for many blocks can start further back than the 16-bit
  earliest hit time of its record, which then saturates.

* A restart packet that arrives while an earlier restart still completes
  its block is admitted only when its slot holds no data, and otherwise
  counts as overflow. A restart packet whose slot is being drained when it
  is classified also counts as overflow. An abandoned restart packet that
  was written into the slot its restart would empty leaves the spectrum
  there with the groups it named missing, because no spare slot keeps the
  old samples. The reference model does not model this last case, and no
  top-level test reaches it.

* The reference model infers requests that fail at once from their absence
  at the ports. It assumes the specified read order of the stages, takes
  the candidate write index to be 0 when it is attached, releases a
  quarantined read ID at the last beat of its late response, and uses the
  ``MEM_TIMEOUT`` it was configured with. A stage-2 read and a record write
  that fail at once are reached only by the model self-test.

* The reference model does not model reorder-window overflow. Top
  ``overflow`` runs without the model and checks the counters and the pulse.

* A write response whose ID is that of a burst in its AW handshake cycle is
  taken as that burst's response. Only a slave that breaks AXI ordering can
  send it, and the formal job assumes it away.

* The read-tracker, write-tracker and splitter proofs are bounded (18, 18 and
  12 cycles). Induction did not close: ``abc pdr`` gave no answer in 10 and
  20 minutes, and k-induction of the read tracker fails its step from an
  unreachable state.

* ``make synth-reduced`` misses 64 MHz by 1.00 ns on its layout estimate
  (1,214,619 cells, of which 241,782 are registers, 30.19 mm²), and the
  synthesis check fails the target for it. The latest path runs from
  ingest's ``head`` into the sequencer's ``switch_index``. At this size
  synthesis builds the repeated modules apart and takes the slack from a
  timing of the whole design with ideal clocks, and the failing endpoints lie
  in several units (ingest, clustering, stage 1, the memory engine and the
  sequencer), so the worst path moves between units as the netlist changes.
  Timing changes to ingest, stage 1, the register block, clustering, the
  boxcar search and the memory engine's write splitter did not bring this
  size to the clock. The port-to-port check passes with the three allowed
  reset paths. The reduced-size top is not laid out, because its small RAMs
  become flops, and the full-size top, which is the size laid out, meets the
  clock by 0.09 ns (``make synth``).

* ``make synth`` with the tiers wired into ``chl_top`` meets 64 MHz with only
  0.08 ns to spare on its layout estimate (670,630 cells, of which 116,272
  are registers, 34.39 mm²), on ingest's path from ``class_index`` into
  ``newest_plus``, and runs of nearly the same RTL have moved by about
  0.15 ns. The run after the write strobes were held at zero while idle gave
  671,963 cells and again 0.08 ns, on the memory engine's write splitter. The timing of the same netlist with ideal clocks and wire loads by
  fan-out gives -2.76 ns, from ``rst_n`` into the upper bits of the register
  block's event counters. A report of every endpoint that fails in that
  timing, run by hand outside the make targets, gives 1,503: 1,376 in the
  window registers of clustering's ``u_close`` (worst -1.62 ns, from
  ``swap_count``), 64 in the register block, 61 in the boxcar search
  (-0.50 ns) and 2 in stage 1 (-0.66 ns), and none in the normalizer. Every
  unit meets the clock after routing, and the top is not laid out as a
  whole.

* The floating-point model's detection check on the dump of top
  ``bright_alpha12`` (``make float-top-bright_alpha12``) finds the S/N 100
  pulse of width 64 at DM trial 61 where it lies at 64, more than one trial
  away. The same holds with the floating-point model of version 1.0. This run
  is not part of ``make test``.

* One cover point is waived with its reason
  (``dv/coverage/cover_waivers.txt``): a candidate write answered with
  SLVERR. A hit absorbed by the short list, as the counters see it, is hit
  by ``span_double``. The
  five points that were lost with the sweep-window clustering (all 32 slots
  open, an overflow for want of a free slot, a full candidate ring, its
  ``RING_FULL`` event and the interrupt by record count) are hit again by the
  reworked ``clusters`` test, and ``span_overflow`` gives an overflow veto
  without the storm flag. The points that only unit testbenches reach count
  through the cover modules bound into the clustering, boxcar and ingest
  testbenches.

* The clustering split moved five pure functions (the lowest and first set
  bit of a slot mask, the two index steps and the sweep-window test) into the
  package ``chl_clu_pkg``, where Verilator records no line or branch point.
  Their bodies are excluded from line and branch coverage with that reason,
  so no coverage figure covers them, although every clustering test runs
  them.

* The equivalence jobs take the registers of the reference as free at
  power-up and compare SRAM macros at their pins only.

* Two mutants are waived (``m002`` in ``chl_ingest`` and ``m028`` in
  ``chl_ctt``): each changes the reset value of a register that is only read
  after it has been loaded.

* The tail-RAM guard of the boxcar prefetch never acts at 256 spectra per
  block, so ``tail_port_shared`` restates it. ``tail_write_apart`` checks the
  timing that makes it unneeded.

* In a subband whose top delay is below 128, the window of 384 sums reaches
  past ``I + 255`` into the slot of the next block, whose sums no sample
  uses. Stage 2 reads them as part of the window, so an error on such a beat
  still flags the group, while a poisoned slot there does not.

* At full size with the narrow tables that the stream tests generate, pulses
  in neighbouring DM trials merge into one cluster. The full-size targets use
  the default tables.

* In ``make target-detect TARGET_SIMULATOR=sim``, run on the RTL as it
  stands, three of 100 width-64 pulses are found more than one DM trial away
  from their true trial, because neighbouring trials give nearly the same
  S/N for wide pulses: the pulses in DM trial 991 (records at 997 and 993)
  and in trial 136 (record at 132). The run finds 97 of 100 (95 needed), with
  no unmatched candidate above S/N 8 and no veto, and the reference model
  agreed on every one of 92,467,611 checks.

* A full-size top-level test needs a cycle limit of about 12 million
  (``+max_cycles``), three times the default.

* A repeat of a complete spectrum that arrives while the spectrum is being
  released may count as duplicate or stale, as the specification allows.

* At the reduced size a tier pass of stage 1 is bound by its tile loads,
  because each subband loads up to 640 beats for 128 to 256 compute cycles.
  In the stage-1 testbench (80% request ready, one beat a cycle) the tier
  passes take about 5,400, 5,100 and 4,500 cycles for 2,048, 1,024 and 1,024
  compute cycles, beside about 9,100 for the base pass. At full size the
  compute cycles bind (``make cycles``).

* A report for the part that starts a tier stage-1 slot replaces the slot's
  poison bit. Should that report arrive after the report of a later part of
  the same slot, which needs a write response held back for a whole pass, the
  later part's failure is lost.

* As in the base, a tier window reaches past ``J + L - 1`` by ``128 - topk``
  sums in a subband whose top delay is below 128. No sample uses them, but an
  error on their beats flags the group.

* The tier mask rings of stage 2 (99 words of 272 bits) fill six 256 x 48
  macros, about a third of their bits.

* Row T4 names a unit ``mem`` test of the partial-write poison, but the
  memory engine keeps no tier poison. The engine's unit test checks only that
  a failed or timed-out tier burst is acknowledged as failed, and the poison
  must be tested where it is kept, in the sequencer and stage 1.

* The memory engine forms ``WSTRB`` of a tier burst from the request's part
  and does not use the client's ``strb``. A tier client whose ``strb``
  disagrees with its part is caught only by the bound checker in simulation.

* Verilator records the eight lines of the two tier selection functions of
  ``chl_mem_addr`` as never run, although the unit test uses every tier ring
  and the mutants on those lines are killed. ``chl_mem_addr`` still reaches
  94% of its lines.

* The proof of the tier write byte map takes the address of a run's beat
  from the run splitter proof, whose bound is 12 cycles. No bounded job runs
  a whole tier tile through the splitter, which takes a run every second
  cycle.

* The rounds of starving write clients change the base write order in one
  case: a client that starves again while another starving client still
  waits is now served after it. Only the top-level tests named in this
  change's report were rerun to show that the base outputs are unchanged.

* The read arbiter keeps its rule that stage 1 goes first when both read
  clients are starving, so stage 2 can wait as long as stage 1 starves again
  before each of its runs ends.

* The sequencer does not check the tier tile position in each report of the
  tier unit against the slot it gave the corner turn. The tier tiles of a
  tier are matched to blocks by their order only.

* The tier 3 pulse of ``tier_smoke`` cannot raise a hit, because a tier 3
  sample is unflagged only from ``511 + max_s delta2k(s, T)`` tier samples
  after the history start, which is past the 16 blocks (512 tier samples) of
  the run. Tier 2 raised no hit in the experiment either. Only tier 1 was
  seen to detect its pulse.

* The ``TABLE_CLAMP`` counter of a tier is fed by stage 1 and stage 2 through
  one event bit, as the base counter is. A clamp that both stages report in
  the same cycle counts once where the specification counts it once per
  stage.

* The clustering contexts take 49 Kbit (128 words of 383 bits) in a
  one-write one-read RAM. Each word keeps the sweep windows of the cluster and of the
  short-list entry, which could be formed again from their peaks after a
  swap. Synthesis maps the 128 words to twelve two-port macros of 256 words,
  so half of each macro is unused.

* A tier pass that clustering ends after ``CTRL.ENABLE`` has fallen and
  risen again saves a valid context, which the next block then resumes. No
  test covers an enable toggle that short.

* The veto-span checker of clustering follows a tier's stream by the
  design's own decision to keep the tier context. That decision is checked
  only against the unit testbench's model, on the records.

* Clustering's tier cases have 24 cover points of their own
  (``chl_clu_tier_cov``, listed under Clustering tier passes in the coverage
  plan). The clustering unit test hits every one of them with seed 1 in
  Verilator (``make coverage COV_UNITS=clu COV_TOP_TESTS=``), and it passes
  in both simulators with 1,131 checks and none failed. The top-level
  testbench does not bind that module, so these points count the unit test
  alone, and it is not known which top-level tier test reaches them. The two
  tier veto points are reached in tier 1 only, the overflow veto only with
  ``DELTA_T`` at 1, and the reopen and queue points are not split by tier. A
  context dropped in the first pass of a tier after reset is not counted,
  because the context RAM has no reset. The whole ``make coverage`` of the
  final tree counts 314 points, 313 hit and 1 waived.

* The corner turn's output buffer holds 16 beats of 256 bits in flops,
  because each of its two readers needs a read port of its own. ``make
  synth-unit UNIT=ctt`` gives 44,213 cells and 3.89 mm² at full size, against
  26,799 cells and 3.59 mm² with the four-beat buffer, and meets 64 MHz by
  0.12 ns. ``make pnr-ctt`` routed it with no DRC or antenna violation and
  no unrouted net, with a worst setup slack of 4.07 ns (slow corner) and a
  worst hold slack of 0.32 ns (fast corner), and passed ``check_layout.py``
  (10 passed, 0 failed). ``make equiv EQ_RUN=unit_ctt`` proved the
  synthesized netlist equal to the RTL and the routed netlist equal to the
  synthesized one.

* Each run of the corner turn takes a request cycle, during which no base
  beat moves, so the readout of a tile takes at least ``9 NUM_CHANNELS / 8``
  cycles. The unit test prints the readout time of each tile, from its claim
  to its release. Run by hand in the simulator with the plusargs
  ``+full_rate=1 +tier_model=0`` (every ready high but the request ready,
  which is high three cycles in four, and no tier bursts), a tile takes 303 to
  319 cycles at 256 channels, against 259 for the first version. That run
  fails its own check that the tier unit held a beat, as it must. With the
  default stimulus and the tier bursts sharing the engine it takes 697 to
  2,239 cycles (mean 1,186, seed 1, ``make run-sim-ctt``).

* The reference model ties a failed tier stage-1 read to the oldest pass of
  its tier whose stage 2 has not started, and reports a failure after that
  pass's first sample as not modelled. ``tier_slverr`` therefore fails a read
  of coarse group 0, which stage 2 reads before the pass's first sample. A
  failed read of a later group would fail the run even with a correct
  design. Failed tier time-major reads are modelled, but no test makes one.

* ``tier_slverr`` arms its window read error at the first base sample of
  block 8 on ``dd``. Should stage 2 read tier 1's group-0 windows of another
  pass first, the error lands there, and the check that every group-0
  sample of block 8 is flagged fails.

* The random clustering RAM of row T3 is met only in Verilator, which starts
  every run with random memory contents. The simulator runs start from its
  own initial state.

* The tier tests take tier tables that continue a base sweep of 112
  samples, because a tier needs 511 tier samples and its sweep after a
  stream start before its samples are unflagged (about 24 blocks at tier 3
  with these tables). The default tier tables, with sweeps up to about 1,000
  tier samples, are not run at the top level.

* The tier record checks of the testbench accept any record within two
  blocks of a pulse, so a false record near a pulse is left to the reference
  model, which compares every record.

* The unit runs of synthesis, layout and equivalence take a wrapper with
  flat ports as their top for every unit with table reads (stage 1, stage 2,
  the boxcar search, the normalizer and the register block, under
  ``syn/unit``), which builds each table read interface at the widths of
  ``chl_top`` and passes the unit the parameters ``chl_top`` gives it. Before
  the wrappers the unit runs built that interface at its default widths (10
  address bits, 16 data bits), so the tier bits of the DMF read address of
  stage 2 and the register block were lost, and the equivalence of both gave
  no answer. Both are now laid out and proved in their wrappers (see the
  tools guide).

* The tier target runs take the routing and checks of the top-level tier
  tests, which compare every tier sample, hit, tier ring beat, record and
  trigger with the reference model and its tier checker. Detection is judged
  by the floating-point model and latency by the testbench.

* The tier targets send every spectrum at 2,097 cycles, because the passes
  of a block with every tier take 89.1% of the block time in stage 2 (``make
  cycles``), so the 1,100 cycles per spectrum of ``target-detect`` would
  overflow the reorder window. The top trials of tier 3 need 8,244 tier
  samples of history and one super-block of statistics, 272 blocks, before
  a pulse can be searched. The detection run is therefore 344 blocks (about
  185 million cycles) and the latency run 170 blocks (about 91 million). At
  the reduced size the simulator ran about 3,000 cycles a second on the
  loaded machine, which would give the two runs 17 and 8 hours, and a
  full-size model has four times the channels.

* ``make cycles`` adds up the passes as the stage testbenches run them one
  at a time, each from start to done. It counts no gap between the passes of
  one block, and it does not measure the boxcar search, clustering or the
  output, which the review also puts near 89% of the block time with every
  tier.

* Each tier pulse of the tier targets starts on a tier sample, lasts a whole
  number of tier samples and follows its trial's tabled delays exactly, times
  *D*. The runs therefore show neither the S/N lost to a pulse that straddles
  tier samples nor a DM between two trials. The floating-point model sets the
  S/N that the block is compared with in either case.

* With every tier enabled, the five top-level tier tests pass in the
  simulator at seed 1, bit for bit against the reference model and its tier
  checker: ``tier_smoke`` (4,235,358 checks), ``tier_dms`` (7,976,197),
  ``tier_wrap`` (6,937,197), ``tier_live`` (5,315,739) and ``tier_slverr``
  (3,714,605). ``tier_dms`` and ``tier_wrap`` passed only after the fix of
  row T-clu4, and ``tier_slverr`` after the reference model was brought to
  the fault rule of row T-top1. In Verilator all five pass with the same
  check counts on the final tree, built on its own with ``make
  build/vl/top/sim``.

* The tier tests send every spectrum at 300 cycles at the reduced size. At
  140 cycles, as first written, the block overflowed with every tier on
  (``OVERFLOW`` 321 and 384 in ``tier_live`` and ``tier_slverr``), because
  the tier passes of stage 1 are bound by their tile loads at this size.

* The tier targets were run at full size on the testbench built with ``make
  build/targets/vl/top/sim``, seed 1. ``make target-rate`` with every tier
  enabled first ran to its end (2,048 spectra, 5,096,791 cycles, 29.5 minutes
  of wall time) and failed on the memory model's check of ``WSTRB`` alone.
  ``OVERFLOW``, ``MISSING`` and the incomplete, duplicate, stale and timeout
  counters read 0, ``TIER_CTRL.ACTIVE`` reads 111, each tier searched 8 passes
  for the 8 base blocks with no table clamp, and the reference model and its
  tier checker gave 0 mismatches in 13,632,565 checks. Stage 1 with every
  tier, which row T13 expects to be bound by memory, therefore kept up with the
  full rate in this run. The run made no hit, record or trigger, so it does not
  load the boxcar search, clustering or the output.

  The memory model flagged every partial beat of the tier time-major rings,
  65,536 per tier and 196,608 in all, each with the strobe of its tier part
  (16, 8 or 4 bytes). The specification allows these beats (Tier time-major
  rings). The tier tests give the memory model the three rings as ranges where
  a partial ``WSTRB`` is allowed, and the targets' own configuration of the
  rings did not, so ``make target-rate``, ``make target-tier-detect`` and
  ``make target-tier-latency`` all printed these errors and failed on them. The
  bytes are still stored by their strobes, and the tier checker compares every
  tier ring beat with the model, so the other figures of the run stand. The
  target's configuration now gives the three rings to the memory model as the
  tier tests do, and ``make target-rate`` on the RTL as it stands passes with
  0 failed of 17,545,048 checks (3,557,136 of them the memory model's), the
  same cycle count and the same reference-model figures, in 586 s of
  processor time.

  Both runs were first tried in Verilator and stopped after 20 minutes of
  wall time, at cycle 2,800,000 of the latency run and 4,100,000 of the
  detection run. At the 6,830 cycles a second that Verilator gave, the two
  runs would have taken about 3.7 and 7.5 hours on a core of their own, and
  ``perf record`` put most of that time in the code generated for the design
  and the testbench's clocked blocks, not in the reference model. The
  simulator ran the same testbench at full size at 23,000 to 40,000 cycles a
  second on the shared machine, so both targets were measured there, at
  seed 1, with ``TARGET_SIMULATOR=sim`` (the results below).

* ``make target-tier-latency TARGET_SIMULATOR=sim`` passes on the RTL as it
  stands. Each of its seven pulses (one base, and one at a block start and
  one at a block end in each tier) gives one record and one trigger at its
  own tier and DM trial, 447 to 678 spectra after its lowest-frequency end,
  against the limit of 1,280. One more record, of S/N 6.01 at base trial
  814, lies near no pulse. The reference model and its tier checker agreed
  on every one of 302,092,646 checks.

* ``make target-tier-detect TARGET_SIMULATOR=sim``, run on the RTL as it
  stands, misses its target in tier 1. The run of 344 blocks places 30
  pulses of float S/N 10 or more in each tier's DM range with the impairments
  of ``make target-detect``, and the reference model and its tier checker
  agreed on every one of 611,654,042 checks. The floating-point model finds
  28 of 30 pulses in tier 1, where 29 are needed for 95%, 29 of 30 in tier 2
  and 30 of 30 in tier 3, with one unmatched candidate above S/N 8 (global
  trial 2047, S/N 11.72), where two are allowed, and no veto. Each of the
  three misses is a wide pulse found two or three DM trials away from its
  own, at about the float S/N: the tier-1 pulses of 128 spectra at global
  trials 1119 and 1219 (found at 1121 and 1217) and the tier-3 pulse of 256
  spectra at trial 2046 (found at 2043 and 2049). These are the misses of
  ``make target-detect``. No change of the search was tried after the
  earlier attempts, and the miss stays listed with this figure.

* Mutant ``m041`` changes the reset value of the sequencer's gap flag, which
  is loaded at a block's first tile before any descriptor takes it. An eqy
  proof on the whole sequencer did not get past its partition step in 10
  minutes, so the row is proved equivalent by ``formal/seq_gap``, which
  restates the flag, the tile count and the descriptor's use of the flag.
  That proof holds for the logic as restated, not for the sequencer's
  netlist.

* ``.ci/run`` misses both figures of its target of 30 minutes on 8 cores and
  200 processor minutes: 33:38 of wall time and 251.3 processor minutes on
  this tree (25:06 and 145.6 before the tiers), of which ``make test`` took
  29:34 and 234.9. The Verilator builds were cut from about 67 to 34
  processor minutes (one C++ file per unit model, the top-level testbench's
  tests in initial blocks of their own, its C++ compiled in 16 groups), but
  the 12 top-level tier runs take about 46 processor minutes, and the
  top-level runs in Verilator take about 2.5 times as long as in the
  simulator. The target was attempted twice since the tiers, and the miss
  stays listed with this figure. On two cores the run would take about 126
  minutes, over CI's limit of 120.

* The segmented index functions of ingest moved into the package
  ``chl_ingest_pkg``, because the window control and the classifier both use
  them, and the function that joins the halves of a ring base moved into
  ``chl_csr_pkg``. Verilator records no line or branch point in a package, so
  these bodies are excluded from line and branch coverage and no coverage
  figure covers them, although every ingest and register test runs them. The
  same holds for ``part_strobe`` in ``chl_tier_pkg``, the byte lanes of a run
  of tier parts that the tier unit and the memory engine share, which the
  tier and memory unit tests, the tier top-level tests, the checkers and
  mutants m318 and m319 reach.

* ``tier_storm`` takes 140 processor seconds in the simulator and 232 in
  Verilator, compile of the simulator included, against a budget of about
  120 per simulator. The run cannot be shortened without losing tier 2's
  statistics (valid from block 12) or tier 2's third pass after the storm.

* ``tier_storm`` places its storm in block 12, where tiers 1 and 2 search on
  valid statistics and tier 3 has none. ``tier_edge`` places the same storm
  in block 25, where tier 3 searches on valid statistics. At seed 1 tier 3
  raises 1,877 hits in its pass of block 25 and 5,973 span hits in all, and
  ``SPAN`` (33,509) equals the span hits on the hit stream and the model's
  count, in the simulator. Only the base pass of block 25 is vetoed.

* ``tier_edge`` vetoes tier 1's pass of block 9 for a storm of its own, with
  six narrow pulses in tier 1's DM range, while the base pass of that block
  is not vetoed. A first try in tier 2 gave no veto in the design or the
  model, because the pulses' hits in the lower trials reached back into the
  block before, and every hit of the storm block then joined the carried
  cluster and was no event, as Clustering specifies. The tier-1 pulses lie
  late enough in their block to avoid that. On the hit stream before
  clustering, tier 1's pass of block 9 holds 52 narrow events and no run
  event, and the base pass none, so the run span of row T10 (``224 / D``
  tier samples) is still not reached by a tier pass at the top level.

* ``tier_edge`` places a pulse at trial 63 of tier 2 in block 12 and of
  tier 3 in block 24. Each gives one record in its own tier at trial 63
  (global trials 255 and 319), at S/N 13.5 and 19.8 at seed 1.

* ``tier_edge`` passes at seed 1 in the simulator and in Verilator with
  7,550,497 checks in each, 6,033,340 of them the reference model's. It
  takes 202 processor seconds in the simulator, compile included, and 340
  in Verilator, build left out, against the budget of about 120 per
  simulator. At seed 2 it passes in the simulator with 7,541,174 checks,
  tier 1's pass of block 9 again the only tier veto. ``tier_storm`` and
  ``tier_dms``, run again in the simulator on this tree, keep 4,042,781 and
  7,976,929 checks. In Verilator the record
  lines that the tier tests print show ``time_high`` with the 16 bits of
  ``time_low`` above it (4,286,644,249 where the simulator prints 25). The
  record checks on the same fields pass in both simulators, and the cause was
  not looked into.

* After the pulse at trial 0 of tier 1 was added to ``tier_dms`` and the
  one-block enable of tier 3 to ``tier_live``, both pass at seed 1 in the
  simulator and in Verilator. ``tier_dms`` gives 7,976,929 checks in both
  (the new pulse gives one record in tier 1 and one in the base), and
  ``tier_live`` 5,331,427 in the simulator and 5,332,028 in Verilator.

* The difference in ``tier_live``'s count comes from the testbench and not
  from the design. With ``+trace_first`` and ``+trace_last`` set (seed 1),
  the simulator and Verilator print the same AXI handshakes and the same
  transfers on ``u_dut.dd`` and ``u_dut.hit``, cycle for cycle, from reset to
  cycle 1,273,224. That span holds the whole first run with its tier-3
  enable for one block, its drain and the set-up of the next run. The first
  line that differs is the end of the first run's drain, which the host
  reaches at cycle 1,245,130 in the simulator and 1,245,126 in Verilator.
  Four cycles are the length of one APB transfer of the host. The test
  thread and the background record service of the APB host share the bus
  through one semaphore, and which of them takes it when both ask in the same
  time step depends on the simulator's process order. This is the likely
  cause, but the APB transfers were not traced in Verilator, so the transfer
  that differs is not known. From there every later event is 4 cycles
  earlier in Verilator, the memory model's per-cycle ready and
  latency draws meet the requests at other points, and the reset in
  mid-traffic falls at another point of the pipeline. The reference model
  gives 3,122,615 checks in the first run and 841,424 in the last run in
  both simulators, and 315,454 (simulator) against 316,069 (Verilator) in
  the run cut by the reset. The host counts 109,634 against 109,599 and the
  memory model 940,779 against 940,800, which gives the difference of 601.
  The initial contents of registers and RAMs do not explain it. Verilator
  started from zeros (``+verilator+rand+reset+0``) gives 5,332,028 again, and
  the simulator with ``chl_top`` run in two states from random values gives
  5,331,427 again. The APB host lies outside the testbench files
  of this change, so its arbitration is not fixed. A fix would let the
  background service take the bus only at a fixed offset after the clock
  edge, so that a request of the test thread in the same cycle always goes
  first.

* The progress lines counted ``u_dut.dd`` transfers in a block that ran on
  the same clock edge as the counting blocks, so the simulator printed one
  sample more than Verilator at cycle 200,000 of ``tier_live``. The progress
  line is now printed on the falling edge. After the change the simulator
  prints 69,370 samples at cycle 200,000 of ``tier_live``, the count that
  Verilator printed before. Verilator on the changed testbench prints the
  same 69,370, the record hit times correctly, and passes ``tier_live``
  with 5,332,028 checks (``make run-vl-top-tier_live``), because the APB
  arbitration above is unchanged.

* Verilator 5.052 prints ``$signed`` of a 16-bit field of the 256-bit
  candidate record with the field beside it as its upper bits (``times -14
  to 4294049828`` for ``-14`` and ``36``). A small module with the same
  struct shows this in ``$display`` alone, and comparisons and casts to
  ``int`` give the right value. The tier record checks now take both hit
  times through an ``int`` before they compare or print them. The model
  package prints the same fields with ``$signed`` in its record mismatch
  message, which is left as it is. With this change and the falling-edge
  progress line, ``tier_live`` (5,331,427 checks) and ``tier_dms``
  (7,976,929) pass in the simulator at seed 1 with the counts they gave
  before (``make run-sim-top-tier_live`` and ``make run-sim-top-tier_dms``).

* ``tier_smoke`` and the reduced-size try of ``target_rate`` now compare every
  candidate ring write, record and trigger with the reference model and its
  tier checker, and all six counters of each tier. Both pass in the simulator
  at seed 1: ``tier_smoke`` with 4,239,967 checks (one record and one trigger,
  both compared) and the ``target_rate`` try (``+reduced_check``, a limit of
  3,000,000 cycles) with 2,105,687 checks. The rate try sends 8 blocks of
  noise and no pulse, so its record comparison shows only that no record is
  written. ``target_tier_detect`` and ``target_tier_latency`` take the same
  checks. The reduced-size try of ``target_tier_latency`` (``+reduced_check``,
  a limit of 12,000,000 cycles) passes in the simulator at seed 1 with
  17,680,265 checks, its 8 records and 8 triggers compared. The reduced-size
  try of ``target_tier_detect`` (6 pulses per tier in 16 blocks, a limit of
  14,000,000 cycles, as ``make tier-check-detect`` runs it) passes in the
  simulator at seed 1 with 21,447,129 checks, its 22 records and 22 triggers
  compared, and the floating-point model then finds 18 of 18 pulses (10
  checks, none failed). With a copy of the testbench that flipped one bit of
  each record and trigger on its way to the model (a deliberate test fault,
  not kept), ``tier_smoke`` failed with one record and one trigger mismatch.
  The other tier tests give the same check counts as before the shared code
  was moved: ``tier_dms`` 7,976,929, ``tier_wrap`` 6,937,197, ``tier_live``
  5,331,427, ``tier_slverr`` 3,714,605 and ``tier_storm`` 4,042,781, all
  passing.

* The margin of 1 ns on the 15.625 ns clock that ingest, the memory engine
  and the sequencer should keep in their own synthesis runs is missed by
  ingest at both sizes. The memory engine and the sequencer keep it without a
  change of their RTL. The figures below come from ``make synth-unit`` on the
  RTL of this tree, at the reduced size (256 channels, 8 coarse DMs) and at
  full size. The estimated margin is the layout estimate at the end of the
  synthesis log, and the worst slack is the first line of ``timing_end.rpt``.

  .. list-table::
     :header-rows: 1

     * - Unit
       - Size
       - Cells
       - Estimated margin (ns)
       - Worst slack (ns)
     * - ``chl_ingest``
       - reduced
       - 17,614
       - 0.002
       - 1.43
     * - ``chl_ingest``
       - full
       - 37,671
       - 0.41
       - 2.14
     * - ``chl_mem``
       - reduced
       - 34,029
       - 1.61
       - 1.80
     * - ``chl_mem``
       - full
       - 33,730
       - 1.72
       - 2.00
     * - ``chl_seq``
       - reduced
       - 30,920
       - 2.05
       - 2.29
     * - ``chl_seq``
       - full
       - 30,920
       - 2.05
       - 2.29

  In ingest, the estimate is set by the subtraction of the head from the
  newest index on its way to ``block_start`` at the reduced size, and by the
  class index into the invalid flags of the window slots at full size. Two
  changes were tried and not kept, because neither raised the margin:

  - Keeping the upper bits of the window base one up and one down in
    registers, so that the classifier only selects them after its
    difference, took the ``hdr_index`` paths into ``class_index`` off the 20
    worst endpoints at both sizes. The estimate then gave 0.06 ns (reduced)
    and 0.27 ns (full), and the worst slack fell to 1.19 ns and 1.04 ns, on
    the window base and on ``block_start``.
  - Registering the window span tests of the head and the jump head, formed
    for every source of their next values, also took the drain and release
    paths off the list and passed the ingest unit test with the same 4,968
    checks. The subtractions then moved in front of the new flags. In the
    five versions that were synthesized, the flags or the window base missed
    by 0.2 ns to 1.8 ns in ``timing_end.rpt``, and the estimate stayed
    between 0.05 ns and 0.37 ns.

  Synthesis builds these 32-bit and 64-bit index subtractions only as fast as
  the period needs, so the margin will only grow once they are split over
  register stages or replaced by distances that are kept as the indices step.

* The boxcar search misses the 1 ns margin that its unit runs should keep
  on the layout estimate of ``make synth-unit UNIT=bxs``, at 0.20 ns at full
  size (from ``fetch_index_2`` of the prefetch into the shadow prefix sums) and
  0.53 ns at the reduced size (from ``marker_dm_end`` of the hit queue into
  ``tier_span_limit`` of the block slots). The worst endpoint slack of both
  runs is over 1.8 ns. These are not the paths that missed in the top-level
  runs, which went from the stage-3 bank select through S1 into the
  finalization queue and are now shortened (see Boxcar search in the
  architecture). Synthesis spends spare time on area, so the latest path of
  its estimate moves as paths are shortened, and it is not known whether the
  margin holds once these two paths are shortened too. The top-level
  syntheses were not run on this change.

* Mutant m275 to m284 cover the lines of the timing changes of clustering and
  the boxcar search (deliberate test bugs in copies of the RTL, as every row
  of the mutation table). Mutant m279, which lowers the reach of a queued
  cluster's short-list entry by twice the widest boxcar, is killed by the
  reach case at the end of the clustering unit test. Two clusters are queued
  with their top trial 30 above the peak, one whose reach ends exactly on the
  first sample of the block after next and one whose reach ends a sample short
  of it. Each entry covers a hit on that first sample, and the model of the
  testbench gives the first hit as absorbed and the second as opened. With the
  mutant the first entry is dropped, so its hit opens a cluster and the
  candidates and absorbed events differ from the model. The unit test gives
  1,172 checks in both simulators (``make run-sim-clu`` and
  ``make run-vl-clu``), all passing. All 21 clustering rows and all 14
  stage-1 rows of the mutation table are killed
  (``python3 dv/mutants/run.py --jobs 2 --work build/mut clu sb1``).

* Mutant ``m288``, which adds 1 to the clamped history gap of stage 1,
  is killed by the two history cases at the end of the stage-1 unit test. It
  changes the zeroed tiles only for a gap exactly one sample short of a tile
  boundary (511 - 32 *t* for buffer tile *t*). The cases start the history one
  sample into tile 0 and into tile 7, and the testbench expects each such tile
  not to be read, so the mutant's extra tile requests fail the request count.
  Short delay tables (below 32 samples) keep every sum clear of those tiles.
  Note that this gap never occurs in a stream, because the history start is a
  block index and block indices are multiples of 256, so the mutant changes
  no tile of a legal stream. The cases drive the history start
  directly on the descriptor. For a history start inside a tile, the stage
  leaves out the whole tile, also its samples at or after the start, and the
  specification does not define that case. The unit test gives 734 checks in
  both simulators (``make run-sim-sb1`` and ``make run-vl-sb1``), all
  passing. The other 13 rows of stage 1 and the 14 of the register block are
  killed (``make mutants`` with ``MUTANT_UNITS="sb1 csr"``).

* The refactored units are proved sequentially equal to their RTL before the
  change (``make split-equiv``, see the formal proofs guide), at the
  parameters that ``chl_top`` gives them at the reduced size. The register
  block, ingest, the sequencer and both stage-2 masked-fraction modules are
  proved by the equivalence checker on one side's netlist against the other
  side's RTL. The boxcar search is proved by a Yosys miter with ABC, because
  the checker gave no answer within its budget of 1,800 s either way. At full
  size ingest and the register block are proved by the checker and the
  boxcar search by the miter (the checker was not run on it at that size),
  and the sequencer and the stage-2 modules use no size parameter.
  The checker's proofs start from two reset cycles and compare SRAM macros at
  their pins. The miter route starts from all registers at 0 with reset as a
  free input, so it does not cover other power-up values of the registers
  that reset leaves unset, and it ties X constants to 0 on both sides.

* ``make tier-check-rate`` and ``make tier-check-latency`` were run in
  Verilator at seed 1, on the top-level model of the tree before the
  testbench changes of the Known issues above. Both pass with the check
  counts of the simulator.

  .. list-table::
     :header-rows: 1

     * - Make target
       - Result
       - Checks
       - Cycles
       - Records
       - Triggers
       - Worst latency
     * - ``tier-check-rate``
       - pass
       - 2,105,687
       - 1,157,315
       - 0
       - 0
       - no pulse
     * - ``tier-check-latency``
       - pass
       - 17,680,265
       - 8,937,725
       - 8
       - 8
       - 458 spectra (limit 1,280)

  In the rate try each tier searched 8 passes for the 8 base blocks. In the
  latency try each tier searched 66 passes, every one of the 7 pulses gave
  one record and one trigger, and one record (tier 2, trial 255, S/N 6.41)
  lies near no pulse, as the test reports it. ``make tier-check-detect`` was
  not run in Verilator, because the run did not fit in the time left after
  the model had to be built again.

* The three ``tier-check`` targets ran the Verilator model without
  ``+verilator+coverage+file``, so each run left ``coverage.dat`` in the
  folder that make runs in. They now write it into their own build folder.
