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
       assertion that no cluster outlives two block scans.
   * - A bright, wide pulse is carried again and again, and its candidate
       leaves after more than 1,280 spectra.
     - high
     - A cluster is carried at most once, and a short list of just-closed
       clusters absorbs the pulse's later hits.
     - Unit ``clu`` (bright wide pulse over three blocks); top ``bright``;
       ``make target-latency`` (a 64-sample pulse at S/N 100 at full size gives
       its candidate 416 spectra after its lowest-frequency end; pieces of its
       off-DM trail at low S/N are listed under the known issues).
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
     - A storm is counted in clusters opened per block, with a reset value
       of 16.
     - Unit ``clu`` (30 separate clusters vetoed, a 2,872-hit pulse block
       not vetoed); top ``vetoes``; ``make target-detect`` and
       ``make target-latency`` (no veto).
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

Known issues
------------

Each line below is a test that fails, a target that is missed, a check that
could not be run or a weakness found by reasoning, with its reason. Test runs
that fail stay in ``make test`` and are listed in ``dv/known_failures.txt``.

* Top ``bright`` fails: a 64-sample pulse at S/N 100 gives its candidate and
  five more at S/N 6 to 8 in higher DM trials two blocks later. The cause was
  found by experiment with the reference model. The normalizer's running mean
  takes in 37% of the pulse and gives it back as a dip, which lowers the next
  block's boxcar mean by 1.2 sigma at DM 125. Taking the boxcar statistics
  unclipped or holding them over the next block left three to five extra
  records, and holding the normalizer state over the pulse removed them. A
  mean with a 16 times longer time constant, rounded updates and a warm-up
  ramp gave one record at the reduced size, but at full size it let the
  off-DM trail of wide pulses through as separate candidates from earlier
  blocks (``make target-detect``: 6 unmatched candidates above 8 sigma, 2
  allowed) and still gave 44 records for three S/N 100 pulses. It was not
  taken into the design. Top ``bright_dm`` fails for the same cause (14
  records where 3 are expected).
* ``make target-latency`` finds the S/N 100 pulse at S/N 98.7, with eleven
  records of S/N 6 to 16 from its off-DM trail before and after it.
* The storm veto counts clusters opened, so broadband impulses close enough in
  time to join into one cluster are one event and are not vetoed. The
  zero-DM test (``ZERO_DM_SQ``, off after reset) is the guard against them.
* Tops ``storm_impulse`` and ``storm_sigma`` fail. They run at
  ``ALPHA_SHIFT`` 12, where the mean update, which rounds down, settles the
  mean below the true mean and the quiet blocks before the storm give 7 or 8
  records. In ``storm_sigma`` the block with three times the input noise opens
  16 clusters or fewer at some seeds and at full size, so it is not vetoed.
* Tops ``memfault`` and ``quarantine`` fail on the reference model, not on the
  design. Reads and writes that fail at once while every ID of their direction
  is quarantined issue no AXI transaction, so the model, which sees only the
  ports, expects the sums that the design zeroes. Top ``decerr_writes`` fails
  because the model rejects the record that the host reads from a candidate
  slot whose write failed.
* Top ``stale_run`` fails on the reference model, which admits the stale
  packet that ends a stale run. The specification drops it, as the design
  does.
* The reference model does not model reorder-window overflow. Top
  ``overflow`` runs without the model and checks the counters and the pulse.
* Stage-2 samples built from stage-1 sums whose time-major read failed carry
  the block's fault bit but are not flagged.
* A write response whose ID is that of a burst in its AW handshake cycle is
  taken as that burst's response. Only a slave that breaks AXI ordering can
  send it, and the formal job assumes it away.
* ``make synth-reduced`` misses 64 MHz (see the measured results in the
  README). The reduced-size top is not laid out, because its small RAMs
  become flops.
* Layout and equivalence were run again only for ``out``, ``seq``, ``mem``,
  ``ingest``, ``sb1`` and ``sb2`` at the 0.5 ns hold target, and
  equivalence of the routed ``chl_sb2`` ended without an answer in 30
  minutes, which counts as a failure. The other five units, the one-port
  RAMs of ``ctt``, ``csr`` and ``bxs`` and the timing repairs have not been
  laid out or checked for equivalence since they changed.
* Hold repair stops at its buffer limit in every unit, and the 0.5 ns target
  costs 10 to 20% area in the small units.
* The read-tracker, write-tracker and splitter proofs are bounded (18, 18 and
  12 cycles). Induction did not close: ``abc pdr`` gave no answer in 10 and
  20 minutes, and k-induction of the read tracker fails its step from an
  unreachable state.
* 41 cover points are waived with their reasons, most of them because only
  the failing ``memfault``, ``quarantine``, ``decerr_writes`` and
  ``stale_run`` reach them (``dv/coverage/cover_waivers.txt``). A storm veto
  without overflow and an overflow veto without storm are waived too: with
  the storm counted in clusters opened, an overflow for want of a slot always
  exceeds the reset storm limit.
* Two mutants are waived (``m002`` in ``chl_ingest`` and ``m028`` in
  ``chl_ctt``): each changes the reset value of a register that is only read
  after it has been loaded.
* The tail-RAM guard of the boxcar prefetch never acts at 256 spectra per
  block, so ``tail_port_shared`` restates it. ``tail_write_apart`` checks the
  timing that makes it unneeded.
* Checkers other than the boxcar checker are disabled on the current value of
  ``rst_n`` and can raise a false failure after a reset that covers one clock
  edge.
* Stage 2 reads stage-1 beats that its windows do not use (the slot one block
  ahead for low-delay groups). An error on such a beat still flags the group.
* At full size with the narrow tables that the stream tests generate, pulses
  in neighbouring DM trials merge into one cluster. The full-size targets use
  the default tables.
* In ``make target-detect``, three of 100 width-64 pulses were found more than
  one DM trial away from their true trial, because neighbouring trials give
  nearly the same S/N for wide pulses.
* A full-size top-level test needs a cycle limit of about 12 million
  (``+max_cycles``), three times the default.
* A repeat of a complete spectrum that arrives while the spectrum is being
  released may count as duplicate or stale, as the specification allows.
