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
       one candidate 416 spectra after its lowest-frequency end).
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

Known issues
------------

Each line below is a test that fails, a target that is missed, a check that
could not be run or a weakness found by reasoning, with its reason. Test runs
that fail stay in ``make test`` and are listed in ``dv/known_failures.txt``.

* Top ``bright`` fails: a 64-sample pulse at S/N 100 gives its candidate and
  five more at S/N 6 to 8 in higher DM trials about 400 spectra later. The
  reference model gives the same records, so the specified algorithm is at
  fault, most likely the normalizer's running mean, which absorbs part of a
  long bright pulse and undershoots after it. The same low-S/N records follow
  the S/N 100 pulse of ``make target-latency`` at full size.
* The default storm limit of 4,096 hits per block vetoed the block of a
  64-sample pulse at S/N 100 at full size (12,501 hits), so it was raised to
  16,384. A storm of RFI between the two limits is no longer vetoed.
* Equivalence of the routed ``chl_csr`` and ``chl_sb1`` ended without an answer
  within its budget, which counts as a failure. Both had reads past the end of
  an array, since removed, and have not been rerun.
* The reduced-size top is not laid out. At 256 channels the corner-turn banks
  hold exactly 4,096 bits and stay flops, and synthesis estimates a 5.07 ns
  miss on ``dm_seen`` in ``chl_bxs_prep`` at that size. Layout is done unit by
  unit at full size instead.
* Hold slack after routing is positive but below the 0.2 ns margin in
  ``chl_sb1`` (0.02 ns) and ``chl_sb2`` (0.01 ns).
* The synthesis, layout and equivalence figures were measured before the
  masked-spectra flag was added to stage 2 and before the last fixes, and have
  not been measured again.
* The test plan has no cover properties or covergroups, so ``make coverage``
  reports lines and branches only.
* The read-tracker proof is bounded at depth 18, and the write tracker of the
  memory engine has no proof.
* Two mutants are waived (``m002`` in ``chl_ingest`` and ``m028`` in
  ``chl_ctt``): each changes the reset value of a register that is only read
  after it has been loaded. An equivalence proof of ``m002`` did not finish.
* The reference model does not model reorder-window overflow, whose timing
  depends on back-pressure, nor stage-1 read errors. The floating-point model
  does not follow a table swap.
* At full size with the narrow tables that the stream tests generate, pulses
  in neighbouring DM trials merge into one cluster. The full-size targets use
  the default tables.
* In ``make target-detect``, three of 100 width-64 pulses were found more than
  one DM trial away from their true trial, because neighbouring trials give
  nearly the same S/N for wide pulses.
* A repeat of a complete spectrum that arrives while the spectrum is being
  released may count as duplicate or stale, as the specification allows.
