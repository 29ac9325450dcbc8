Chilwa-SPS microarchitecture
============================

This document describes how the units of Chilwa-SPS are built. What is seen at
the ports and registers is specified in the interface specification, which
takes precedence where the two differ.

Organization
------------

The block has one clock and one synchronous reset. Twelve units talk through
SystemVerilog interfaces with modports, declared beside the package
``chl_pkg``. The top module ``chl_top`` has flat ports and only wires the units
together. It builds the register block with the tiers, so ``CONFIG.TIERS``
reads 1, and gathers the tier counters of stage 1, stage 2 and the boxcar
search into the event vector. The boxcar search takes the tier of each veto
span from clustering's ``release_tier``, beside the span set and index that
the sequencer forwards one cycle after the release. Every unit has a bound checker module in ``rtl/chk`` that carries its
concurrent assertions.

.. list-table::
   :header-rows: 1

   * - Interface
     - From
     - To
     - Transfer
   * - ``chl_spec_if``
     - ``chl_ingest``
     - ``chl_norm``
     - One 8-channel group of a released spectrum, or a fill marker
   * - ``chl_norm_if``
     - ``chl_norm``
     - ``chl_ctt``
     - One group of normalized samples, an end-of-spectrum beat with the
       zero-DM mask, or a fill
   * - ``chl_mem_wr_if``
     - ``chl_ctt``, ``chl_sb1``, ``chl_out``
     - ``chl_mem``
     - A run of beats at a ring, stream and offset, then its data, and one
       acknowledgement per burst
   * - ``chl_mem_rd_if``
     - ``chl_sb1``, ``chl_sb2``
     - ``chl_mem``
     - A run request, and every returned beat with its tag and position
   * - ``chl_tile_if``
     - ``chl_ctt``
     - ``chl_seq``
     - Tile slot claims and acknowledged tiles
   * - ``chl_stage_if``
     - ``chl_seq``
     - ``chl_sb1``, ``chl_sb2``
     - Block descriptor offered, taken and finished
   * - ``chl_dd_if``
     - ``chl_sb2``
     - ``chl_bxs``
     - One dedispersed sample
   * - ``chl_hit_if``
     - ``chl_bxs``
     - ``chl_clu``
     - A hit, or an end-of-DM or end-of-block marker
   * - ``chl_cand_if``
     - ``chl_clu``
     - ``chl_out``
     - A released candidate or veto
   * - ``chl_tbl_rd_if``
     - stages
     - ``chl_csr``
     - A table read in a given bank, data two cycles later
   * - ``chl_tier_beat_if``
     - ``chl_ctt``
     - ``chl_tier``
     - One readout beat with its tile place, tiers and tier slots
   * - ``chl_tier_wr_if``
     - ``chl_tier``
     - ``chl_mem``
     - One 8-beat tier burst with its part, its data with strobes, and one
       acknowledgement per burst
   * - ``chl_tier_done_if``
     - ``chl_tier``
     - ``chl_seq``
     - A written tier tile per tier, with its slot and fault bit

RAMs
----

Every array of more than 4,096 bits sits behind one of two RAM wrappers.
``chl_ram_1p`` takes a read or a write per cycle and ``chl_ram_1w1r`` takes a
write and a read. In synthesis (with ``CHL_SRAM_MACROS`` defined) the wrappers
tile the PDK's single-port and two-port SRAM macros in depth and width, and
smaller arrays are flops. For each array the macro shape that covers it in the
least area is chosen at elaboration from the catalogue in ``chl_sram_pkg``.
Single-port macros are always written with whole words.

A two-port macro takes about twice the area per bit of a single-port one, so
an array uses ``chl_ram_1w1r`` only where a read and a write can fall in one
cycle by design. Where a unit puts two request streams on a single-port RAM,
its checker asserts that they never want the RAM in the same cycle.

In the flop arrays an address past the last entry, which exists when the depth
is not a power of two, writes nothing and reads as zero.

The arrays of the ingest, normalizer, corner turn, candidate queue, write
tracker and table units at full size are listed below, with the macros the
selection gives.

.. list-table::
   :header-rows: 1

   * - Array
     - Words x bits
     - Wrapper
     - Macros
     - Why two ports
   * - Ingest window
     - 2,048 x 64
     - ``chl_ram_1w1r``
     - 4 of 1024x32
     - Payload is written while the head drains
   * - Normalizer state, per lane
     - 512 x 155
     - ``chl_ram_1w1r``
     - 5 of 512x32
     - Read at issue and written back 13 stages later, every cycle
   * - Corner turn, per bank and tile half
     - 1,024 x 8
     - ``chl_ram_1p``
     - 1 of 1024x8
     -
   * - Candidate queue
     - 32 x 169
     - ``chl_ram_1w1r``
     - 8 of 64x22
     - A FIFO, pushed and popped in one cycle
   * - Write staging buffer
     - 64 x 256
     - ``chl_ram_1w1r``
     - 8 of 64x32
     - Bursts are staged while earlier ones go out on W
   * - K1, per bank
     - 1,024 x 16
     - ``chl_ram_1p``
     - 1 of 1024x16
     -
   * - DMF, per bank
     - 2,560 x 16
     - ``chl_ram_1p``
     - 5 of 512x16
     - The base entries and 512 per tier

Ingest
------

The parser checks the CRC-16 of the 14 header bytes at the second header beat
and classifies the packet one cycle later against the window base,
``max(head, newest - 7)``. Payload beats are written one cycle after they
arrive into a 16-slot window RAM of ``16 * NUM_GROUPS`` words of 64 bits, with
the slot taken from the low four bits of the spectrum index. Present and
INVALID bits per group, and an index tag per slot, are held in flops and set
only when a packet ends correctly, so a malformed packet leaves no trace.

Sixteen slots replace the nine of the original plan. With a power-of-two
count, a jump of any length needs no modulo, and a packet far ahead of the
head can be written while the skipped spectra are still being released.

The head is released when it is complete, when the newest index has reached
head + 8, or one spectrum per cycle while a block is completed before a jump or
a stop. A spectrum with data drains one group per cycle through a registered
RAM read into a four-entry output FIFO, and a missing spectrum is a one-cycle
fill. The pacing clock raises the newest index during an outage, so blocks and
their candidates keep flowing without packets.

Normalizer
----------

Each group is split into four two-channel tokens issued on consecutive cycles.
A token reads the even-bank and odd-bank state words (mean and variance
accumulators, gain, warm-up count, tile count, clip count and the tile sums S2
and S4, 155 bits) and the channel-mask byte, then passes a fixed 13-stage
pipeline in which every multiply takes two stages. The deviation square and the
kurtosis products are reduced to a sum and a carry word in the first stage and
added in segments in the second. The new state is written back at stage 13,
well before the same channel returns at least 128 cycles later, and the checker
asserts that distance.

The mean accumulator (28 bits) and the variance accumulator (36 bits) hold 12
bits below the Q8.8 mean and the Q16.8 variance. The deviation, the clip test
and the gain take only the upper bits, *m* and *v*. The step shift is chosen in
stage 3 from ``ALPHA_SHIFT`` and the bit length of the warm-up count, and
``ALPHA_SHIFT`` values above 12 are used as 12, so that a step never drops
accumulator bits. The mean step ``d * 2^(12 - a)`` is formed by a left shift in
stage 5 and added in stage 6.

The variance update is computed as
``(V - v * 2^(12 - a)) + (d^2 >> 8) * 2^(12 - a)``. The first term is formed in stages 3 to 5 from the state alone,
the second in stage 6 from the square, and the sum is added in two 18-bit
halves in stages 6 and 7. Neither term is negative, so the lower clamp is
never needed, and the upper one never acts either, because the sum cannot
exceed ``2^36 - 1`` for any step shift from 0 to 12. The upper clamp is kept
as specified. The unit testbench drives the variance towards both ends, since
neither limit can be reached.

The gain ``G(v)`` comes from generated constant tables (``rtl/gen``): a
256-entry table for small variances and two 128-entry mantissa tables for even
and odd exponents. An end token per spectrum carries the zero-DM sum. A fill at
the last spectrum of a tile runs through all channels as flagged when a
spectrum of the tile has run through them, so the tile decisions still reach
the corner turn. Events from both lanes pass through pending counters that
emit one pulse per cycle, so no count is lost.

When every spectrum of a tile is a fill, no such pass is made. The pass would
only zero the tile sums and mask every channel, and the next data spectrum
starts the sums and clip counts anew, so no later tile reads its result. The
last fill leaves as a plain fill in one cycle, and ``fill_tile`` is set for one
cycle so that the register block adds ``NUM_CHANNELS`` to ``KURTOSIS``, the
count that the pass would have paced out. The corner turn sees 32 masked
spectra and treats the tile as empty. The fills of such a tile leave at up to
eight per 15 cycles, a rate set by the eight output-buffer entries and the
13-stage pipeline.

Corner turn
-----------

Each group beat is written into 8 of 32 byte-wide banks through
``chl_ctt_map``, which places sample (spectrum s, channel c) in bank
``(c + s) mod 32`` at address ``c``. Every bank keeps each of the two tile
halves in a single-port RAM of ``NUM_CHANNELS`` bytes. The tile mask (one
flop per channel) and the spectrum mask (32 flops) of each half sit beside the
banks. A full half is read one channel per cycle from all 32 banks. The
registered word is rotated by ``c mod 32``, masked and placed in a 16-beat
output buffer, while the other half fills. Up to four written tiles wait for
their acknowledgements in a table matched by tag, and tiles are reported done
in order.

A half is written only while it is not full and read only while it is, so its
RAM never sees a write and a read in one cycle. The last group write of a tile
reaches the RAM one cycle after its beat, and the end beat that marks the half
full comes at the earliest in that cycle, so the first read of the half
follows the last write by at least two cycles. The half is released once both
readers of the output buffer have taken its last beat, three or more cycles
after its last read, and only then accepts the next tile. The first write of a
new tile can therefore fall in the cycle of the last read of a tile, but
always on the other half. A restart or flush completes the block with fill
tiles before the new block starts, so it passes through the same hand-off. A
reset empties both halves and starts the fill in half 0. The reads still in
the pipeline are dropped, and the old contents are never read.

The output buffer has two readers, the time-major write and the tier unit,
each with its own pointer and handshake. An entry is freed once both pointers
have passed it, and a bank read is issued only while an entry is free, so the
reader that lags holds the readout. A tile is written as runs of one burst (8
beats, at offset ``p * NUM_CHANNELS + 8 k`` with the tile's tag), and a run is
requested only when its 8 beats are already in the buffer. Its beats then
follow the accepted request with no gap, so a granted run never waits for the
tier unit. This matters because the memory engine serves one write run at a
time. With a whole tile as one run, as in a first version, the run waited for
readout beats, the readout waited for a full tier queue, and the tier burst
that would empty the queue waited for the run. With 16 entries the readout
keeps streaming while either reader lags by a burst. The base side spends one
request cycle per run, so a tile takes at least ``9 NUM_CHANNELS / 8`` cycles
to read out when nothing else holds it, against the ``4 NUM_CHANNELS + 32``
cycles in which the normalizer fills a half at full rate. The acknowledgements
of all runs of a tile carry its tag and add up to ``NUM_CHANNELS`` beats, and
an error on any of them marks the tile as failed.

A half whose 32 spectra are all masked is empty. Its claim decides at once
that the half is not read from the banks and that no run is requested for it,
and its tracker entry starts with all its beats acknowledged, so it is done as
soon as the tiles ahead of it are. When neither the claim nor the block that
the tier unit holds has a tier enabled, the half is released in the cycle after
the claim. Otherwise a flop set by the claim offers the tier unit a single
beat with ``empty`` set, at channel 0 with zero data and with the tile's place,
tiers and tier slots. The beat takes no entry of the output buffer and moves
neither pointer, and the half is released in the cycle in which the tier unit
takes it, so a run of empty tiles passes at one tile every two cycles while
the tier unit takes each beat at once. The tier unit takes its enables from
the first tile of each block, which is why the first tile of a block that
follows a block with tiers is handed over even when it is empty and has no
tier. Done is kept a single-cycle pulse, so empty tiles queued behind one
another finish a cycle apart.

The tier beat carries the channel, the tile's place in its block and the tiers
and tier slots that the sequencer offered in the tile's claim cycle.
``empty`` is low on every beat of a tile that is read out. The tier unit takes
beats of a written tile with no tier enabled as well, so the readout of such a
tile never depends on the enables.

Sequencer
---------

The sequencer counts blocks formed, started and finished by each stage and
keeps up to eight descriptors in a flop queue indexed by those counts. Tile
claims stop when eight blocks hold descriptors or the time-major ring is full.
Stage 1 waits while it leads stage 2 by more than ``S1_BLOCKS - 32`` blocks,
and stage 2 waits for stage 1. A table swap toggles ``next_bank`` at once and
marks the next block that ingest starts as the switch block. ``swap_busy`` is
held until the boxcar search starts a block of the new bank or the pipeline is
empty. The register file passes two sticky bits with each swap request, one
set by K1 or DMC writes (history start) and one by K2 or DMF writes (flush),
and the sequencer marks the switch block's descriptor with them. Stage 2 copies
the flush onto every dedispersed sample, the boxcar search flags every trial's
history at a flushed block while keeping its statistics, and clustering queues
the clusters carried into it. Stage-1 memory errors reported with ``done`` set
the fault bit of the block's descriptor before stage 2 takes it. The
descriptor also carries one bit per tile of the block, set when the corner
turn saw a failed write for that tile or reported it empty. Only a failed
write sets the descriptor's fault bit.

Stage 2 is offered a block only after clustering has released the block that
stage 2 started before it. A flag is set by stage 2's ``start`` and cleared by
the release, which is registered first because it arrives late in the cycle,
so the next block is offered two cycles after the release. In the same
registered cycle a release whose block was vetoed for a storm is passed to the
boxcar search as ``bxs_span_set``, with the block's first index. The hold adds
the tail of each block in the boxcar search and clustering to stage 2's block
time. Every block that stage 2 starts is released, also at a restart, a flush
and a disable, so the hold cannot stop the pipeline.

**Tier passes.** The tier enables are sampled into a four-entry queue at each
block start by ingest and leave it as the corner turn claims the block's last
tile. The head gives the tiers of the next claim (``claim_tier_enable``), and
it is copied into a per-block enable array at the block's first claim. Each
tier has its own instance of ``chl_seq_tier``, which keeps the tier tile slot
(``claim_tier_pos``, advanced after the last part of a tier tile), the number
of tier slots in use, the stage-1 position as slot and part, and one entry per
descriptor slot for the tier fields of the pass. Each entry holds a bit that
marks a block starting the tier's stream, and each stage keeps the history
start of its last pass of the tier, which a marked block replaces with
``I / D``. This keeps two 64-bit starts per tier instead of one per block. Reports of
tier tiles arrive in tier tile order, so a queue of the slots of the blocks
that enable the tier, filled at their first claim, tells which block a report
belongs to and which tier tile it covers. Each entry keeps two bits per tier
tile. The zero bit is set by a failed or an empty tier tile and forms the
pass's ``tile_fault``, so stage 1 reads the tile as zeros without reading the
ring. The fault bit is set by a failed tier tile only and, with the stage-1
memory errors of the tier's pass, forms the pass's fault bit, as the base tiles
do. A block is
complete for stage 1 when its base tiles are formed and the last tier tile of
every enabled tier has been reported.

Each stage has a start pointer and a done pointer, each a block count with the
tier of its current pass. The next pass is the lowest enabled tier above the
current one, or the base pass of the next block, and the block counts advance
only with the last pass of a block. Stage 2 takes a pass once stage 1's done
pointer has passed it. Stage-1 memory errors are kept per pass. When stage 1
finishes the last pass of block *N*, a per-tier shift register of the enables
of the last ``2D`` finished blocks gives whether the tier slots of block
``N - 2D`` are released, together with the base slots of block *N* - 2. A
tile claim waits when its block enables a tier, the tile starts a tier tile
and the tier has no free slot. Clustering releases the pass that stage 2
started last, so a flag set at each stage-2 start records whether that pass
ends its block, and only that release counts for ``idle``. Per-tier swap notes
(K1 or the tier's DMC, K2 or the tier's DMF) travel with the base notes to the
switch block.

Stage 1
-------

Stage 1 double-buffers one subband of time-major samples (32 channels by 768
samples, times ``I - 512`` to ``I + 255``). The loader fills one buffer with
the next subband while the compute side reads the other, and the two swap at
the end of each subband. Each buffer is stored as 64-sample words in even and
odd banks, and each bank is split in halves so that every 32-byte read beat
writes one RAM. The double buffer (``chl_sb_buffer``, shared with stage 2)
therefore holds eight one-port RAMs, one per buffer, bank and half. Tiles
before the history start are never fetched and read as zero. The same holds
for a tile whose write failed and for an empty tile, both marked in the
descriptor's tile bits. Stage 1 keeps the tile bits of the two blocks
before the current one, so a failed tile is zeroed in all three blocks that
read it. The 64-bit distance to the history start is registered in the gap
step of a pass and clamped in the mask step that follows, because the
subtraction and the clamp together do not fit in one cycle.

Each run is written with a tag that indexes a table of 16 open runs. The table
adds up the acknowledged beats and errors of a run's bursts, and when the
run is complete stage 1 reports its block number (modulo 64), coarse DM,
subband and result to the stage-2 poison map, with the tier, stage-1 slot and
part of its pass. A tile load with an error beat
marks its buffer, and every series summed from that buffer is reported as
failed, whatever the result of its own write. Each entry has a busy bit,
set when its run's request is taken and cleared at the run's last
acknowledgement, and a new run takes the lowest free entry, picked a cycle
ahead from the busy bits with the entry on offer left out, so the pick adds no
logic to the request path. A run whose response is slow holds only its own
entry while later runs pass it. New runs wait while all 16 entries are busy.

Each cycle one channel's delay comes from a table read and a three-stage
16 x 16 multiply, a pair of words is read, and a two-stage funnel shifter
(``chl_sb_funnel``) adds 64 samples into 64 lanes of 16 bits. The multiply
registers the two table words, multiplies the channel factor by each 4-bit
slice of the DM factor, and then adds and rounds the four products as
``chl_sb_delay`` does for stage 2. Its first stage and the narrow slices keep
the product clear of the table read, which left too little of the cycle for
a product by half the DM factor. The pipeline is therefore a cycle longer than
one with ``chl_sb_delay``, which only delays every run by a cycle.
A chunk of 64 sums reserves four slots in a 16-beat write queue before its
first channel is issued, so the pipeline never stalls mid-chunk, and each
(d, s) series is written as one 16-beat run. A block takes
``NUM_SUBBANDS * NUM_COARSE * 128`` compute cycles, 262,144 at full size.

A buffer is loaded only while it is empty and read only while it is full. It
is marked full after its last beat is written, and empty when the last read of
its subband leaves the read stage, so a load write and a compute read never
meet on one RAM. The loader needs at least five cycles from that release to
its first write, even with a memory that answers at once. A late or failed
load only delays the compute side, which waits for the full buffer. The bound
checker asserts for every RAM that no write and read fall in the same cycle.

A tier pass runs on the same loader, buffers and lanes. ``chl_sb1_pass``
takes the descriptor and sets the shape of the pass from its tier: the
number of coarse DMs (``NUM_COARSE / 2``), the chunks of 64 outputs (two for
tier 1, one for tiers 2 and 3), the beats written per chunk and per run
(``16 / D``), and the run's first beat, ``16 s1_block + s1_part * 16 / D``.
The tier-3 pass computes one chunk and writes only its first two beats, so
half of its lanes are idle. The window is the 16 tier tiles before the block
and the ``8 / D`` tiles of the block, so buffer tiles ``16 + 8 / D`` to 23
are marked as zero and never fetched, and the loader wraps at the tier's own
``TIERk_TM_TILES``. The history start is compared with ``I / D``, so the same
tile rule zeroes the tier tiles before ``Hk``. The faults of the 16 tiles
before the block are kept per ring, and each pass shifts in only the
``8 / D`` tile faults of its own block, so a tier tile whose write failed is
zeroed in every pass that reaches it. Block numbers count the base passes
only, so a tier pass reports its runs against its block. A clamp in a tier
pass pulses the tier's own clamp output rather than the base
``TABLE_CLAMP`` event, and sets ``TABLE`` as in the base. With every tier
disabled the stage works exactly as before. At full size the tier passes take
65,536, 32,768 and 32,768 compute cycles.

Stage 2
-------

Stage 2 caches K2 once per block. For each coarse group its loader
(``chl_sb2_load``) reads the 16 fine DMs, computes every subband's top delay
with a second multiplier, and forms the stage-1 delay of the highest channel
from DMC through a second table port and the top K1 entry on the same
multiplier while it is idle. Added to the top subband's stage-2 delay, it is
the sweep that every sample of the trial carries. The loader then issues window
requests of the beats that hold each window, 24 when the window starts on a
beat and 25 otherwise, into one of two window buffers of 32 subbands by 400
sums. The pending count of a load follows the beats requested, so a beat past
the window is never read and its error can fail no group. The compute side adds one subband
per cycle into 32 lanes of 18 bits through the same double buffer, banks and
funnel as stage 1. A word holds 32 sums, so each subband takes seven words in
each bank. Finished chunks go into four output slots, reserved when a chunk
starts and drained one sample per transfer, which keeps one sample per cycle
at full size. At the reduced size the boxcar search sets the pace and stage 2
stalls on ``ready``.

Stage 2 keeps a poison map of the stage-1 runs of the last 64 blocks, one
word of ``NUM_SUBBANDS`` bits per block and coarse group, in a 1W1R RAM.
Because stage 2 reads only the 32 most recent blocks and stage 1 leads by at
most eight, the map is indexed by block number rather than by ring slot. A
bit holds until the block 64 numbers later reports the same run. Reports from stage 1
wait in a 16-entry queue and each takes a read and a write of its group word.
After the top delays of a group are known, the loader reads the word of every
block that each subband's window reaches, at most three per subband, and
marks the window buffer as failed on a poisoned bit. The scan waits for the
read of a report and ends long before the window beats have arrived.

A window buffer is released when the last read of its coarse group leaves the
read stage. The loader then reads the next group's fine DMs and forms its top
delays before it requests a window, so its first write comes tens of cycles
after the release.

A tier pass runs through the same loader, buffers and lanes. It has
``NUM_COARSE / 2`` coarse groups and ``64 + 256 / D`` outputs per trial, that
is six, four or three chunks of 32, so its compute takes 98,304, 65,536 and
49,152 cycles at full size (``make cycles`` measures 99,145, 66,260 and 49,820
from start to done). The DMF and DMC reads carry the pass's tier above the
entry, and the sweep is formed from the tier's tables as in the base. The
pass's first window beat, ``16 s1_block + s1_part * 16 / D - 4`` for the
lead-in of 64 sums, is formed once at the pass start. Each request subtracts
its top delay in beats and wraps once into the tier's ring. Tier requests are
20, 16 or 14 beats long, one more for a window that does not start on a beat,
so the 400-sum window buffers of the base hold them.
The history limit of a tier sample adds the lead-in of 64 to the base limit.
A tier pass reports a clamp on ``tier_clamp``, for the tier's own
``TABLE_CLAMP`` counter, rather than in the event vector.

A tier-3 trial has only three chunks, so a tier-3 pass uses three of the four
output slots. A trial's first chunk then issues only after the first chunk of
the trial before it has drained, and the masked-fraction set-up of a trial
cannot overwrite that of the trial before it.

Each tier keeps its stage-1 poison in the same RAM as the base, behind the base
words, with 64 slot uses per coarse group. A tier's slot uses are numbered from
0 after reset, one for each pass that starts a slot (``s1_part`` 0). Stage 1
reports a tier run with ``poison_tier``, ``poison_part`` and, in
``poison_block``, the number of the slot use modulo 64, and it must number base
blocks by base passes only. A report of part 0 replaces the subband's bit and
a report of a later part adds its failure, so a slot stays poisoned until the
pass that next starts it. The scan reads the slot uses that the used sums of a
window reach, from its start up to the pass's last sum, at most three per
subband and 32 back. Because the tier rings hold 36 slots or more and stage 1
leads by a few uses, a number modulo 64 never names two slots in reach.

The masked fraction of a tier pass is counted by ``chl_sb2_tier_mask``. Each
tier has a ring of 33 words of 256 tier-spectrum masks, each word with the
count of masked tier spectra before it, in one single-port RAM. At the pass
start the unit forms the pass's ``256 / D`` tier masks, reads the word at the
tier's position and writes it back with the new masks, and a word that the
pass starts takes the running count. The unit also keeps the last 64 masks of
each tier for the lead-in. A trial reads the two words around the spectrum
before its first window, forms the first count from the word counts and one
256-bit population count, and then slides the window by one spectrum per
sample. The pass writes its word in the two cycles after its start, long
before its first trial is set up.

The unit does not look at the history start. Positions and counts run on
across history starts, so every word written since reset agrees with the
running count. A window that reaches before the history start, or before the
first pass after reset, starts before ``Hk + 511``, so the history limit flags
its sample whatever the count. The rule that spectra before the history start
count as not masked therefore never changes an output.

The buffers, the poison map and the tier mask rings take the following RAMs.

.. list-table::
   :header-rows: 1

   * - Buffer
     - RAMs
     - Words per RAM
     - Macros per RAM at full size
   * - Stage-1 tile buffer
     - 2 buffers x 4
     - 192 x 256 bits
     - four 1P 256 x 64
   * - Stage-2 window buffer
     - 2 buffers x 4
     - ``7 * NUM_SUBBANDS`` x 256 bits (224 at full size)
     - four 1P 256 x 64
   * - Stage-2 poison map, base and tiers
     - 1
     - ``160 * NUM_COARSE`` x ``NUM_SUBBANDS`` bits for a power-of-two
       ``NUM_COARSE`` (10,240 x 32 at full size)
     - ten 2P 1024 x 32 for the whole map
   * - Stage-2 tier mask rings
     - 1
     - 99 x 272 bits
     - six 1P 256 x 48 for the whole ring

Boxcar search
-------------

``chl_bxs`` keeps a 65-entry running prefix sum, 24 bits wide and allowed to
wrap, and 64 flag bits, so every boxcar is one subtraction per width. While the
current trial runs, the prefetch in ``chl_bxs_prep`` reads the next trial's
63-sample tail and its statistics row into a shadow history. ``Div_w`` and
``Th_w`` are formed one width per cycle into one of two threshold banks. A
seven-stage sample pipeline tests all widths, applies the clip, accumulates
``n``, ``n_out``, S1 and S2, and picks the best width with constant-multiplier
scores.

The prefetch reads two single-port RAMs. The macro shapes are those that the
RAM wrapper chooses.

.. list-table::
   :header-rows: 1

   * - RAM
     - Words
     - Content
     - Full size
     - Reduced size
   * - Tail (``u_tail``)
     - ``NUM_DMS * 8`` of 152 bits
     - Flag and value of samples 192 to 255 of a trial, eight to a word
     - 5 macros of 8192 x 32
     - 5 macros of 1024 x 32
   * - Statistics (``u_state``)
     - ``NUM_DMS + 3 NUM_TIER_DMS`` of 55 bits
     - ``mu``, ``sigma``, the valid bit and the clip-off bit of every base and
       tier trial
     - 5 macros of 512 x 64
     - 1 macro of 512 x 64
   * - Tier sums (``u_acc``)
     - ``3 NUM_TIER_DMS`` of 88 bits
     - ``n``, ``n_out``, S1 and S2 of a tier trial between the passes of its
       super-block
     - 9 macros of 512 x 32
     - 192 words (not mapped)

The last 64 samples of a trial are collected in a register, and each word is
written in the cycle after its eighth sample. Sample 192 is stored but never
used. The prefetch reads one word every eight cycles and passes its samples to
the shadow history one per cycle, so a fetch still takes 64 cycles. Writes take
the port first. When a write needs the RAM in a cycle in which the prefetch
would read it, the prefetch waits one cycle.

In normal operation this never happens on the tail RAM. The prefetch of trial
*d* + 1 starts in the cycle after the first sample of trial *d* is accepted and
reads its last word 56 cycles later, while the first tail word of trial *d* is
written after its sample 199. The last word of trial *d* - 1 can be written in
the cycle in which trial *d* starts, one cycle before the first read. On the
statistics RAM the write-back comes from the finalization unit at any time, and
it delays the start of a prefetch by one cycle when the two meet.

A per-trial seen bit in flops stands in for a RAM reset at a stream start. Its
set and clear are registered before they reach the vector, and the block index
that continues the stream is formed ahead of the next block start, so neither
the sample port nor the index compare drives the whole vector. No prefetch
starts in the cycle after a set or a clear.

The span of the last storm veto is kept as a valid bit and a 7-bit count of
the blocks between the vetoed block and the next block to start, saturating at
127. Because stage 2 starts a block only after the block before it has been
released, the vetoed block is always the last one that the boxcar search
started. The test ``I_M - S(d) <= E`` with ``E = I_N + 255`` and
``I_M = I_N + 256 (gap + 1)`` therefore becomes ``S(d) > 256 gap``, a 15-bit
compare in place of a 64-bit subtraction, and the first index that comes with
the release is not used. Each block takes the span when its first sample is
accepted. A release in that same cycle counts for the block, unless the block
starts the stream, which clears the span. The compare is made on the trial's
sweep when its last sample leaves the accumulation stage, and its result is
queued with the trial's sums, so the finalization unit writes ``mu_b`` without
the range where it is set.

At the reduced size the top's synthesis removes the tier sums RAM, because
no unit issues a tier pass there yet, so its macros are not known.

**Tier passes.** A tier pass runs through the same pipeline as a base pass.
Tier *k*'s trial *T* has its statistics row at ``(k + 1) NUM_TIER_DMS + T``,
after the base rows, so the row address is the tier and the trial's low bits
side by side. A tier trial has no tail. Its prefetch is one read of the
statistics row and of its sums, and the shadow history is set to flagged,
because the 64 lead-in samples refill the prefix sums before the first
sample that can hit. Trial 0 of a pass is fetched as a base trial before the
pass is known, and fetched again after the threshold read when the pass is a
tier pass. A lead-in bit travels with each sample and blocks its hit and its
accumulation. The tier pass samples never touch the tail RAM or the seen bits,
and the base stream test and the history flags of a restart or flush take
base passes only.

``chl_bxs_tier`` places each tier pass in its super-block from the low bits of
the block number. The first pass of a super-block starts the sums at zero,
the others resume them from the sums RAM, and the last hands them to the
finalization unit, which writes the statistics row. Every other pass writes
its sums back when the trial ends. A tier continues its stream when it had a
pass in the block before and the base pass of its block did not start the
base stream. A stream start sets a per-tier bit that marks the statistics in
use as not valid until the next super-block begins.

Each tier's span is kept as a 10-bit count of the base blocks since its veto,
saturating at 1,023. At the start of a tier pass of part *p*, the test
``256 m - S(d) <= E`` becomes ``S(d) > L (gap - p - 1)``, which is always
true when ``gap - p - 1`` is negative, so the pass takes one flag and a 17-bit
limit that every trial compares with its sweep. A base veto sets every tier's
span. A tier's stream start clears a span that was set before the base pass
of its block, which leaves the span of a base veto of that same block in
place.

A DM_END marker holds the input for one cycle in a base pass. In a tier pass
the sample that leaves the pipeline in that cycle is the next trial's first
lead-in sample, which cannot hit, so the marker goes into the hit queue
beside it and a tier pass takes one cycle per sample (98,304, 65,536 and
49,152 cycles at full size), as its budget requires.

Hits and markers go in order through an eight-entry queue into one shared
40-stage restoring divider (``chl_bxs_div``), which also serves the mean and
variance divisions of the finalization unit (``chl_bxs_fin``, with a 26-stage
square root). The output therefore stays in order, and back-pressure from
clustering stalls the input.

Three paths of the boxcar search are cut for timing without moving any sample,
hit or statistics write by a cycle. The start sums of a trial are taken from
its bank into a register as the trial's first sample leaves stage 2, which
holds because the bank of a trial in flight is never written. S1 is added in
carry-select segments of 9 bits, and beside it the complement of S1 less one,
which is its negation, from the sample less one that stage 2 registers. The
magnitude of S1 that the finalization queue stores is then one select after
one carry chain. The threshold add takes the mean already shifted by the
width, from a register loaded one stage earlier while the shadow mean holds.
The checker asserts the three conditions.

.. list-table:: Unit synthesis of the boxcar search (``make synth-unit UNIT=bxs``)
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Layout estimate (FLOW-040)
     - Worst endpoint slack
   * - Full size, before
     - 95,051
     - 18,487
     - 0.04 ns
     - 1.89 ns
   * - Full size, after
     - 95,488
     - 18,627
     - 0.20 ns
     - 1.91 ns
   * - Reduced size (``NUM_COARSE=8``), before
     - 90,087
     - 17,542
     - 1.02 ns
     - 0.45 ns
   * - Reduced size (``NUM_COARSE=8``), after
     - 90,866
     - 17,676
     - 0.53 ns
     - 1.82 ns

The worst endpoint slack is that of ``timing_end.rpt``. Before the change the
latest paths ran from the stage-3 bank select and first flag through S1 and
its negation into the finalization queue, and from the width code through the
scaled mean into the thresholds. After it, the layout estimate of the unit
finds its latest path elsewhere (see Known issues in the design review).
The unit test (``make run-sim-bxs`` and ``make run-vl-bxs``) passes with the
same check counts as before the change, 109,740 in the simulator and 109,795
in Verilator.

Clustering
----------

``chl_clu`` holds 32 clusters in flops with block-relative 12-bit times and
takes one hit per cycle. It keeps the scan sequence (start, close, keep and
release of a block), the block index, the swap of the tier contexts and the
decision on each scanned record, and it is split into four modules around
them.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``chl_clu_match``
     - Compare and scan stages, the bounds of each hit, the compares against
       the clusters, the short list and the veto span, and the forwarding of
       the cluster that the hit ahead changed
   * - ``chl_clu_slots``
     - The cluster slots with their open and parked masks, the update of a
       joined or opened cluster, and the selector of the cluster to close or drop
   * - ``chl_clu_storm``
     - The storm measure, the block's hit and event counts and the veto span
   * - ``chl_clu_close``
     - Parking and queueing of closing clusters, the record write, the next
       and current short lists, the block flags and the release engine
       (``chl_clu_release``)

The modules share three interfaces, each with a modport per side:
``chl_clu_cluster_if`` carries the clusters and their masks,
``chl_clu_short_if`` the short list, and ``chl_clu_scan_if`` the record in the
pick stage with its compare results and what the scan did with it. Types and
helper functions are in ``chl_clu_pkg``.

Each cluster and short-list entry keeps its peak with its sweep, and the sweep
windows are held as 16-bit offsets from the block. The bounds of a hit are
formed once from the hit alone, and the window terms once per cluster when its
peak changes, so each pair needs compares only. The late and early bounds
without the width also serve as the near bounds of a time range. The cover
terms of a hit against every cluster and entry are registered one cycle
before the pick, together with the same terms against the hit ahead of it, so
that the cluster which that hit joined or opened is judged from both without a
stall. This holds because a cluster's ranges only widen and its window is that
of the old peak or of the new hit. A DM_END record takes the clusters it has
passed from the same DM term and forwarding, so no separate compare is made
for it. The first match is picked by a prefix OR of log depth. After a block
start the record in the pick stage is compared once more, because the start
moves every time one block back.

A joined cluster and an opened one take each field from the same source, the
scanned hit, and differ only in the enables. Closing clusters are parked when
they are carried, or written one per cycle into a 32-entry candidate queue,
which the release engine drains in closing order or replaces with one veto
record. A close and a drop never fall in the same cycle, so one selector picks
the cluster for both. A closing cluster is copied into a register and its
record is written to the queue in the next cycle. The release engine reads
the records of a block only after the block has closed, two cycles or more
after its last write, and the checker asserts that no write meets a read of
the same entry. With each ``release_block`` it gives ``release_storm``, set
when the block was vetoed for a storm, and ``release_index``, the first index
of the block, which the sequencer passes to the boxcar search.

A cluster is parked only when its peak time is not negative, that is when the
peak lies in the block just scanned. Parking and reopening shift the times by
one block, so the peak of a reopened cluster is negative until a new hit takes
it. The start of a time range is kept in 17 bits and stops at the floor of that
range, because a cluster whose peak moves on in every block can be carried
many times. Its record offset saturates at 16 bits.

The next short list is built in the entry order of the queue, through one
write port. Each push writes its range at the entry of its queue position.
After the block's last cluster has closed, a walk of one entry per cycle
appends the short-list entries whose reach is at or past the block end,
lowest entry first, until the list holds 32. When the block is vetoed, the
walk goes on over the parked clusters and clears them, so nothing is carried
out of a vetoed block. Every entry is moved one block back as it is written,
so the rotation at the next start is a plain copy. The walk takes at most 32
cycles per block and ends before the block is handed to the release engine,
so the list is complete before the next scan rotates it in.

The storm measure needs only the previous hits of the stream. Registers hold
whether the current DM trial has had a hit and a narrow hit, the times of its
last hit and last narrow hit and the time at which its current run began, and
a scan marker clears the two flags. A hit that opens a cluster increments the
block's event count, and so does one of these events unless its hit is
absorbed or joins a cluster that has the carried flag.

A storm veto sets the veto span when the block is done: its end E, held as a
16-bit signed offset from the block being scanned, and two absorbing blocks.
Each block start of the same stream moves E one block back, stopping at
-32,768, which lies before the boxcar of every hit, and uses up one absorbing
block. A block that starts the stream and reset clear the span. The compare
stage tests ``i - S(d) - w < E`` on the low end of the hit's widened window,
which it already forms, in the same cycle as the cluster compares. The test
applies in an absorbing block, and in any later block when the hit's sweep is
below ``SPAN_SWEEP``, a bit that the input stage registers with the hit. With
no storm veto in the stream, E stays at -32,768 and the test fails. A span hit
is consumed without being taken. It counts in the block's hits and raises the
``SPAN`` event, and it changes no cluster, entry or event count. It does move
the run tracking of its trial (the seen flag, the last hit and, when it
starts a run, the first hit) but never splits a run, and the narrow tracking
ignores it.

**Tier passes.** Clustering takes each pass of a block as a scan of its own,
with the pass's tier held for the whole scan. Times count in tier samples from
the pass's first tier sample *J*, which the compare stage forms by taking the
64 lead-in samples off the offset of every tier hit, so the cluster logic is
the same for every pass. Only the pass length ``L = 256 / D`` changes: it sets
the carry edge, the reach edge, the shift of parked clusters, short-list
entries and the veto span at each start, and the run span of ``224 / D``. A
record of a tier pass carries its peak as the tier sample ``J`` plus the peak
offset, trials within the pass and times in tier samples, with the tier in
flag bits 6:5, and the output converts them. A veto record keeps the block's
first index *I*, as does the release index that the sequencer passes to the
boxcar search.

The carried clusters and the next short list of the pass that ran last stay
in the flops. When a pass of another tier starts, a swap of 33 cycles writes
them, one slot a cycle, into that tier's context in a RAM of 128 words
(4 contexts of 32 slots, 383 bits a word, 49 Kbit) and reads the starting
pass's context back into the same flops. With every tier disabled no swap
takes place and the scan runs as before. Each word holds a slot's cluster
with its parked bit, and the next short-list entry of the same position with
its listed and vetoed bits. The RAM sits behind the one-write one-read
wrapper, because the swap reads one context and writes the other in the same
cycle.

With the tier passes, ``make synth-unit UNIT=clu`` gives 134,946 cells, of
which 20,586 are registers, against 114,119 and 19,470 before, and meets the
15.62 ns clock by the layout estimate with 0.16 ns to spare (0.92 ns before).
The context RAM takes twelve two-port macros of 256 by 32 bits. ``make equiv
EQ_RUN=unit_clu EQ_NETLIST=synth`` proves that netlist equal to the RTL, with
the macros compared at their pins, in 721 s on one thread. ``make pnr-clu``
lays the unit out with a worst setup slack of 3.83 ns at the slow corner, a
worst hold slack of 0.31 ns at the fast one and no router DRC violation. The
routed netlist has not been proved against the RTL.

Five changes keep the swap, the keep walk and the hit update off each other's
paths, with the unit's ports and the cycle of every output unchanged. The
swap slot and its one-hot pick are registers that run beside the swap count,
and the context save reads its slot through the load pick of the slots, beside
the close pick, so the swap pointer never reaches the park decision. The
reopen of a starting pass is registered a cycle ahead from the terms of the
contiguous flag. Every write of the next short list is registered with its
slot and its distance, and the entry is moved one block back as it is stored,
so neither the keep pick nor the close pick meets a subtraction or the enables
of the 32 entries. The rotation and the context save read the list well after
the last write of a block, and the checker asserts that no write is pending
when either of them reads it.
Every free slot takes the fields of a taken hit, so only the joins wait on the
compares, and a free slot is read by nothing before it opens. The widened
bounds of a hit add the width to ``DELTA_T`` first. The window bounds are still
formed from the peak in the pick stage and the context word keeps its 383
bits.

.. list-table:: Unit synthesis of clustering (``make synth-unit UNIT=clu``)
   :header-rows: 1

   * - Run
     - Cells
     - Registers
     - Layout estimate (FLOW-040)
     - Worst endpoint slack
   * - Before
     - 134,820
     - 20,586
     - 0.33 ns
     - 1.02 ns
   * - After
     - 133,902
     - 20,819
     - 1.65 ns
     - 1.40 ns

``chl_clu`` has no size parameter, so the unit run is the same at both sizes.
Before the change its latest paths ran from ``swap_count`` into the window
registers of ``u_close`` and into the open mask. After it, the latest path of
the layout estimate runs from the forwarding of the compare stage into the
cluster fields, and the worst endpoint slack is that of the hit bounds in
``u_match`` from the ``hit_in`` port. The unit test passes with 1,106 checks
in both simulators, the count that the simulator gave before the change. The top-level tests ``smoke``, ``clusters``,
``span_double``, ``tier_smoke``, ``tier_storm`` and ``tier_dms``
(``make run-sim-top-<test>``), which compare every record, trigger and counter
with the reference model, pass in the simulator with the same check counts as
before the change of both units. They were not run in Verilator.

A tier context has a valid bit and a 4-bit stamp, the sequence number of the
next block, both in flops. A base pass start counts the block, and it clears
the valid bit of every tier whose stamp names another block, so that the
short stamp never wraps onto an old context. A rise of ``CTRL.ENABLE`` and
reset also clear them. A tier pass keeps its context when the bit is set and
the stamp matches. A dropped context restores with no parked cluster and an
empty short list, so its clusters release nothing. A kept context continues
the tier's stream when the base pass of the same block continued the base
stream. Otherwise the pass queues the parked clusters with the carried flag,
with their peaks taken from the tier's previous first sample, as the base
does at a restart, and a flushed pass queues them and keeps its short list.

Each pass keeps a veto span of its own. A base storm veto also sets every
tier's span, held one pass length further out, so that the tier's pass of
the same block is its first absorbing pass. A flag per tier marks such a
span, which the tier's own stream start in that block keeps. A base stream
start clears every span. Absorbed hits, vetoes and released records of a
tier pass raise the tier's own events, base records are counted by the
output, and span hits of every pass count in ``SPAN``. The tier of each
released pass leaves with the release (``release_tier``), for the boxcar
search's tier spans.

Output
------

``chl_out`` turns each released candidate into its record and its trigger
record in the cycle it is accepted. It checks the ring against a write slot
that counts records still in flight and issues one-beat ring writes tagged 0
to 7. An acknowledge bit per tag lets acknowledgements return in any order,
while ``CAND_WRITE_INDEX`` advances in record order. Trigger records wait in a
16-entry FIFO and leave as two beats. Interrupt coalescing counts committed
records and ages the oldest one not yet reported.

A record of a tier pass takes its tier from flag bits 6:5. The peak's tier
sample *j* becomes ``D j + D - 1`` by a shift with the low bits set, the trial
fields get the global offset of the tier from a constant per tier, and the hit
times are shifted left by the tier and saturated to 16 bits. A veto keeps the
block's first index. The trigger record carries the flags byte unchanged.

Registers
---------

``chl_csr`` takes an APB access in the first cycle of its access phase and
answers from registers after one wait state (three for a ``TBL_DATA`` read),
and registers every write for a cycle before its decode, so no path runs from
an input port to an output port. A ``TBL_DATA`` read takes its table, bank and
entry into a request register in its first access cycle, and only that
register reaches the table RAMs and flop arrays. It keeps the read-write
registers in one table of address, mask and reset value. The read data is
selected by a decode of the address of the previous cycle, which APB holds
from the setup phase on, so ``paddr`` reaches only flops on its way to
``prdata``. The checker asserts that this address equals ``paddr`` whenever an
access is taken. The 47 saturating counters are in ``chl_csr_counters``. They
are reset from a flop of their own a cycle after ``rst_n``, so that ``rst_n``
reaches only that flop and bit 0 of each counter, never the saturating sum.
The late cycle cannot be seen: a counter read in it returns 0, and an event in
the first cycle after reset is kept in bit 0. The ``KURTOSIS`` counter also
adds ``NUM_CHANNELS``, and one more for an event of the same cycle, when the
normalizer sets ``fill_tile``, and saturates at ``2^32 - 1``. The normalizer
never sets ``fill_tile`` in the late cycle. After a disable the
register file holds the pipeline enable low until ingest, the memory engine
and the sequencer are idle, so a quick re-enable waits for the drain. The
tables are in ``chl_csr_tables``. K1 and DMF use one single-port RAM per bank,
and the small tables are flops. Stage 2 reads DMC through a second read port,
and the K1 entry of the top channel of each bank is also held in flops, for
the sweep of each DM trial.

The host writes and reads back only the inactive bank, and every stage reads
the bank its block was started with. A stage reads the inactive bank only
while a swap is pending, when table accesses are refused. Should a stage read
and a host read-back still want one RAM in the same cycle, the stage read is
served and the read-back waits for the next free cycle, so stage reads keep
their full rate. The checker asserts that a host access never meets a stage
read on one RAM.

**Tier part.** The tier registers (``TIER_CTRL`` and the six ring registers of
each tier) are rows of the same register table, and the ring registers carry
the idle rule of the base ones. ``TIER_CTRL.ACTIVE`` is not stored in the
register block: it is read from the input ``tier_active``, which the sequencer
drives with the tiers it latched at the latest block start. The parameter
``TIERS_BUILT`` sets ``CONFIG.TIERS`` and gates the tier enables in ``cfg``,
so a top without the tiers keeps every register and table but never enables a
tier. ``chl_top`` sets it to 1.

``TBL_SEL.TIER`` goes with the table into the range check, the write and the
registered read request. Each tier has a DMC table of ``NUM_COARSE / 2``
entries and a threshold table of 7 in flops beside the base ones, and the
stage ports select them by the tier above the entry, reading 0 past the
table's last entry as the base does. The tier DMF tables share the base DMF
RAM of their bank, which grows to ``NUM_DMS + 3 NUM_TIER_DMS`` entries (2,560
at full size, 320 at the reduced size). The base table fills the first two
parts of ``NUM_TIER_DMS`` entries and tier *k* the part ``k + 1``, so the RAM
address is the entry's low bits under a three-bit part number and the port
keeps its two-cycle latency. The host and stage arbitration of the RAM is
unchanged.

At every swap the register block hands the sequencer one history note and one
flush note per pass tier. The base notes are set by writes of K1 and the base
DMC (history) and of K2 and the base DMF (flush). The notes of tier *k* are
set by K1 or tier *k*'s DMC and by K2 or tier *k*'s DMF, because K1 and K2 are
shared, so a swap of tier tables alone moves neither the base history start
nor the base flush. The notes are ``swap_history``, ``swap_flush``,
``swap_tier_history`` and ``swap_tier_flush``, valid with ``swap_req``.

Memory engine
-------------

Read and write runs each pass a fixed-priority arbiter with a starvation
counter per client, then a run splitter of their own (``chl_mem_addr``). The
splitter multiplies the stream number by ``S1_BLOCKS`` in two stages, adds the
stream base, and issues one INCR burst per cycle, limited by the run, the
stream end and the 4 KB page.

The read tracker (``chl_mem_rd``) holds 16 slots whose number is the ARID. It
registers the R channel and counts beats per slot to route them to their
client, so ``RREADY`` is always high. A separate drain delivers zero flagged
beats for timed-out slots and for bursts refused while every slot is
quarantined. A quarantined slot is freed only after its drain has finished and
all its late beats have arrived.

The write tracker (``chl_mem_wr``) stages each burst of the active run into an
8-beat region of a 64 x 256 two-port RAM, queues the slot for AW once staged,
and reads W beats ahead in AW order through a four-entry output FIFO. Each B
response, timeout or refusal becomes one acknowledgement. Per-slot
down-counters, loaded at the address handshake, detect timeouts one slot per
direction per cycle, and events pass a pending counter that counts coincident
events exactly.

The write arbiter has six clients: the output, the corner turn, the three tier
clients and stage 1, in that priority order. Starving clients are served in
rounds. A mask of the clients served in the current round is cleared once no
starving client is left outside it, so a client that starves again waits for
the others of the round. Each tier client (``tier1_wr`` to ``tier3_wr``,
``chl_tier_wr_if.engine``) asks for one burst of 8 lines at a beat offset of
its tier's time-major ring. ``chl_mem_tier`` turns the request into an
ordinary run of 8 beats on ring ``RING_TM`` with the client's tier, so it
passes the same splitter, tracker, timeout and acknowledgement as the base
writes. It also forms the byte lanes of the request's parts, bytes ``first * 32
/ D`` to ``(part + 1) * 32 / D - 1`` for ``req_first`` and ``req_part``. The lanes are registered with the run
when it is granted, are kept per write slot as the burst is staged, and leave
with each W beat through the output FIFO. Base runs carry all ones. The engine
does not use the client's ``strb``, and the checker asserts that it equals the
lanes of the parts.

Each request carries its tier (``mem_req_t.tier``) into the splitter. The
splitter selects the tier's ``S1_BLOCKS`` and ``TM_TILES`` as it captures the
run, so the stream multiply and the stream size start from registers, and it
selects the ring base one stage later, ahead of the base add. The burst
generator, whose limit recurrence is the splitter's critical loop, is
unchanged. Both arbiters compare each wait count with ``STARVE_LIMIT`` as the
count is written and keep the result in a flop, so that the compare no longer
lies on the path from the configuration to the grant and the client's ready.
The engine keeps no tier poison. A failed tier burst is only acknowledged as
failed, and the tier unit, the sequencer and stage 1 carry the fault.

Tier unit
---------

``chl_tier`` forms the samples of the three downsampling tiers from the corner
turn's readout and writes them into the tier time-major rings. Every readout
beat (one channel of base tile *t*) is offered to the unit from the corner
turn's output buffer, which the base write reads with a pointer of its own,
so the unit may lag the base write by up to the buffer's depth. The beat
carries its channel, the tile's place in its block
(``t mod 8``), the tiers enabled for the block and, per tier, the slot of the
tier tile that the base tile fills. The corner turn claims those slots, so the
unit keeps no ring position and no state from one tile to the next.

.. list-table::
   :header-rows: 1

   * - Port
     - Interface
     - Function
   * - ``beat_in``
     - ``chl_tier_beat_if.tier``
     - Readout beat with ``channel``, ``place``, ``enable``, ``tier_pos`` and ``empty``
   * - ``tier1_wr``, ``tier2_wr``, ``tier3_wr``
     - ``chl_tier_wr_if.client``
     - One write client per tier: 8-beat bursts with ``WSTRB``
   * - ``done_out``
     - ``chl_tier_done_if.tier``
     - Per tier, a tier tile with its slot and its ``fault`` and ``empty`` bits

The enables are taken from the first beat of a block (place 0, channel 0) and
held for the block, so a tier tile's *D* parts all see the same enables. After
reset every tier is off until the next block starts.

The beat is registered, and one adder tree sums pairs, quads and octets of
samples. Each tier adds ``2^(r - 1)`` for its shift *r*, shifts
arithmetically and limits to -127 ... 127, and its ``32 / D`` bytes go into a
queue of 16 lines (two bursts), with the part number ``t mod D`` and the first
part of the tier tile that is not yet written. When the eighth line of a group
of 8 channels is queued, a request is issued for the burst at beat offset
``tier_pos * NUM_CHANNELS + c``, with that first part (``req_first``), the
part (``req_part``) and a tag. After the request is accepted, the lines are
sent with their bytes shifted to ``(t mod D) * 32 / D`` and ``strb`` set for
the bytes of parts ``req_first`` to ``req_part``. The other bytes are 0, so
the empty parts before the part are written as zeros. ``chl_tier_map``
computes the offset and the part.

The unit keeps the first unwritten part of each tier. It is 0 at the start of
a tier tile and after its last part, and a part with data moves it to the next
part. An empty tile comes as one beat with ``empty`` set. Its part is not
written on its own, because its zeros go out with the next part of the tier
tile that holds data. When the empty part is the last part of a tier tile and
an earlier part held data, the unit holds ``ready`` low and sends
``NUM_CHANNELS`` zero beats of its own through the adder tree and the queues,
with the strobe from the first unwritten part to the last part. This zero
sweep follows the burst, order and acknowledgement rules of any other write. A
tier tile in which no part holds data is not written at all.

A beat is taken only while every tier queue has room for it, and the first
beat of a tile, an empty one included, also needs a free entry in a table of 4
tiles that wait for acknowledgements. No beat is taken during a zero sweep.
Two bursts per queue let the unit take one beat per cycle while memory accepts
each tier's beats at that rate. Each entry notes the tiers that its tile
writes, and the acknowledgements of each tier are counted per tile by tag.
Tiles leave the table in order once every tier that the tile writes has all
``NUM_CHANNELS`` beats acknowledged, so a tile that writes nothing leaves as
soon as it is the oldest. At the last part of a tier tile the unit reports
the tile's slot on ``done_out``, with ``fault`` set when any write of any part
failed and ``empty`` set when no part held data. An empty tier tile is never
reported failed.

The three write ports follow the rules of ``chl_mem_wr_if``: each request is
one burst of 8 beats at an 8-aligned offset in the tier's ring, data beats
follow in request order, and one acknowledgement comes per burst. ``req_first``
and ``req_part`` give the memory engine the byte lanes of the burst.

Your unit test is ``make run-sim-tier`` or ``make run-vl-tier``. The checker
``chl_tier_chk`` asserts the handshakes, the readout order and the write map:
every byte of a tier tile with data is written exactly once, in a burst whose
strobe is a run of whole parts ending at the part being written, inside the
tile's slot, an empty tier tile is not written, and no other byte is written.
The proofs in ``formal/tier_map`` show the same map. The ``tierK_map_N`` jobs
prove ``chl_tier_map`` for each tier at 1,024 and 768 channels, complete: the
bytes of one tier tile's *D* parts are distinct, lie inside the tile, and
cover all of it. The ``tier_write`` job runs ``chl_tier`` at 8 channels with a
slot ring of 3, free empty beats and a free memory engine, and is bounded at
30 cycles. Each write is one that the beats sent call for and lands in its
tile's slot, in channel order with the strobe of its run of parts, a watched
byte is written exactly once when the tile closes, and each report is empty
exactly when no part held data. Within the bound a tier-1 tile closes by a
zero sweep and tier-2 tiles close with leading empty parts, but no tier-3 tile
with data closes.

Verification
------------

Each unit except the top has a testbench of its own in ``dv/<unit>``, with a
model written from the interface specification. The top-level testbench in
``dv/top`` drives ``chl_top`` through four device models in ``dv/env``: a
packet source with impairments, an AXI4 slave with latency, ID reordering,
interleaving, back-pressure, SLVERR and held-back responses, an APB host, and
a trigger sink. Monitors pass accepted packets, write bursts, the ``dd`` and
``hit`` streams, host records and triggers to the transaction-level reference
model in ``dv/model``, which checks every normalized sample, stage-1 sum,
dedispersed sample, hit, record and trigger bit for bit. The reference model
follows both table banks through a mirror of the host's table accesses and
computes each block with the bank it was started with. A floating-point model
(``dv/model/float_model.py``) repeats the search on the raw spectra and sets
the S/N and detection expectations.

Formal proofs in ``formal/`` cover the corner-turn map, the memory engine's
read tracker, write path, run splitter and tier requests, the tier write map,
stage 2's clamp and the sequencer's gap handling. ``formal/README.rst`` lists
each job with its depth and what it proves. The same properties run as
concurrent assertions in the bound checkers.

Downsampling tiers
------------------

The tiers are specified in the interface specification (Downsampling tiers).
Every unit has its tier part, and ``chl_top`` wires them together. This
section gives the structure they are built with and the budgets they must
meet.

A new unit, ``chl_tier``, sits on the corner turn's readout beside the base
write. For each readout beat (one channel's 32 samples of base tile *t*) it
forms ``32 / D`` tier samples of every enabled tier with one adder tree per
tier, rounds, shifts and saturates them, and places them as part
``t mod D`` of the channel's line. It collects the parts of 8 consecutive
channels and issues one 8-beat partial burst per tier through a write client
of its own, served after the corner turn. Its queue holds 16 lines per tier.
The tier tile slots and their poison bits are kept per tier in the sequencer,
which claims the base slot and every tier slot before a readout starts.

The sequencer issues up to four passes per block to every stage, each as a
descriptor with its tier, the block's first index, bank and flags. A block's
time-major slots, base and tier, are released only when stage 1 has finished
the last pass of the block, so the base ring's condition binds first. Tier
passes of stage 1 use the base loader and lanes with ``NUM_COARSE / 2``
coarse DMs and one or two chunks of 64 outputs, the tier-3 pass with half its
lanes idle. Its window of ``512 + 256 / D`` tier samples fits the 768-sample
tile buffers. Stage 2 computes ``64 + 256 / D`` outputs per trial, and its
tier windows of at most 21 beats fit the 400-sum window buffers. Each tier
has its own stage-1 poison map of 64 slots per coarse group, indexed by slot
use, because a tier window reaches back up to 250 blocks.

Tier trials need no tail RAM, because the lead-in of each pass refills the
boxcar history. The boxcar search, clustering and the register block hold
the tier state described in their own sections.

**Budgets.** At 32.768 µs and full size with all tiers enabled, per block of
536,871 cycles:

.. list-table::
   :header-rows: 1

   * - Figure
     - Base pass
     - Tier passes 1, 2, 3
     - Block
     - Share
   * - Stage-1 compute cycles
     - 262,144
     - 65,536, 32,768, 32,768
     - 393,216
     - 73.2%
   * - Stage-2 and boxcar cycles
     - 262,144
     - 98,304, 65,536, 49,152
     - 475,136
     - 88.5%
   * - Read beats
     - 75,776
     - 56,320 stage 1 and 54,272 stage 2
     - 186,368
     - 34.7%
   * - Write beats
     - 40,960
     - 24,576 partial and 14,336 sums
     - 79,872
     - 14.9%

Traffic rises from 445 to 1,016 MB/s (711 MB/s of reads and 305 MB/s of
writes), so the read channel is 34.7% busy on average, above the quarter of
the port that the base uses. With half the R cycles withheld the reads take
69% of what remains. The reads are not spread evenly. To keep its lanes busy a
stage-1 pass of tier 2 or 3 loads 0.56 or 0.53 beats per cycle (the base pass
0.09), and a stage-2 pass of tier 3 loads 0.31 (the base 0.20). Under the
rate target's withheld cycles, with stage 2's base pass running beside them,
about 0.30 beats per cycle are left for stage 1. Its tier passes are then
bound by memory, take about 67,000, 60,000 and 57,000 cycles, and bring
stage 1 to about 447,000 cycles (83%) instead of 73%. Stage 2 still finishes
a block's passes 352 spectra after the block is complete, because it waits
for its own base pass first. These are estimates, and the rate target with
all tiers on must measure them.

In order of the passes, stage 1 ends its tier passes about 188 spectra after
a block is complete and stage 2 about 352, against 125 and 250 for the base
pass. A tier's candidates therefore leave up to about 102 spectra after the
base candidates of the same block. Added to the worst base latency of 672
spectra and the 7 spectra by which a tier-3 sample can end after the pulse,
the estimate for the worst tier candidate is about 780 spectra, within the
limit of 1,280. The latency target with a pulse in each tier must measure it.

The tiers add about 0.54 Mbit of SRAM: the statistics and sums of the 1,536
tier trials in the boxcar search (220 Kbit), the tier stage-1 poison maps
(197 Kbit), the tier DMF tables in both banks (49 Kbit), the clustering
contexts (49 Kbit) and stage 2's tier mask rings (27 Kbit). The tier DMC and
threshold tables add 3.7 Kbit of flops. The window buffers stay as they are.
In external memory the minimum tier time-major rings take 1.25, 0.88 and
0.69 MB beside the base ring's 2 MB, and each tier stage-1 ring of 36 slots
takes 18 MB.
