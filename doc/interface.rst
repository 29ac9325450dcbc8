Chilwa-SPS interface specification
==================================

Chilwa-SPS searches the filterbank of one telescope beam for dispersed single
pulses. Spectrum packets enter on an AXI4-Stream port, are put back in
spectrum order, normalized per channel and corner-turned into time-major tiles
in external memory. Two subband dedispersion stages form the DM trials, a
boxcar search finds pulses 1 to 64 samples wide, and clustering reduces the
hits to candidates. Each candidate is written as a 32-byte record into a host
ring through the AXI4 master port and is sent as a trigger record on a second
AXI4-Stream port. Software controls the block through APB4 and one level
interrupt.

This document gives everything that can be seen at the ports and registers.
You can write a bit-exact model of the block from it. Where two requests can
meet on one address or resource, the outcome is given, or the order is stated
to be free.

Configurations
--------------

The top module ``chl_top`` has two parameters. Everything else is fixed.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Range
     - Full size
     - Reduced size
   * - ``NUM_CHANNELS``
     - 256 to 1,024, a multiple of 256
     - 1,024
     - 256
   * - ``NUM_COARSE``
     - 8 to 64, a multiple of 8
     - 64
     - 8

Derived sizes are used throughout this document.

.. list-table::
   :header-rows: 1

   * - Name
     - Value
   * - ``NUM_SUBBANDS``
     - ``NUM_CHANNELS / 32``
   * - ``NUM_DMS``
     - ``16 * NUM_COARSE``
   * - ``NUM_GROUPS``
     - ``NUM_CHANNELS / 8``
   * - Tile
     - 32 spectra, starting at an index that is a multiple of 32
   * - Block
     - 256 spectra, starting at an index that is a multiple of 256

Channel 0 is the lowest frequency. Times are spectrum indices. The time of a
dedispersed sample is the time at which the pulse reaches the lowest frequency
of the band.

Ports
-----

There is one clock, ``clk`` (64 MHz), and one synchronous active-low reset,
``rst_n``. Every input is sampled and every output changes on the rising edge
of ``clk``.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Function
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``s_axis_tvalid``, ``s_axis_tready``, ``s_axis_tdata``, ``s_axis_tlast``
     - in, out, in, in
     - 1, 1, 64, 1
     - Spectrum packets (no ``tkeep``, every byte valid)
   * - ``m_axi_aw*``: ``valid``, ``ready``, ``id``, ``addr``, ``len``,
       ``size``, ``burst``, ``cache``, ``prot``
     - out, in, out ...
     - 1, 1, 4, 40, 8, 3, 2, 4, 3
     - Write address
   * - ``m_axi_w*``: ``valid``, ``ready``, ``data``, ``strb``, ``last``
     - out, in, out, out, out
     - 1, 1, 256, 32, 1
     - Write data
   * - ``m_axi_b*``: ``valid``, ``ready``, ``id``, ``resp``
     - in, out, in, in
     - 1, 1, 4, 2
     - Write response
   * - ``m_axi_ar*``: ``valid``, ``ready``, ``id``, ``addr``, ``len``,
       ``size``, ``burst``, ``cache``, ``prot``
     - out, in, out ...
     - 1, 1, 4, 40, 8, 3, 2, 4, 3
     - Read address
   * - ``m_axi_r*``: ``valid``, ``ready``, ``id``, ``data``, ``resp``,
       ``last``
     - in, out, in, in, in, in
     - 1, 1, 4, 256, 2, 1
     - Read data
   * - ``psel``, ``penable``, ``pwrite``, ``paddr``, ``pwdata``, ``pstrb``,
       ``pprot``
     - in
     - 1, 1, 1, 16, 32, 4, 3
     - APB4 request
   * - ``pready``, ``prdata``, ``pslverr``
     - out
     - 1, 32, 1
     - APB4 response
   * - ``irq``
     - out
     - 1
     - Level interrupt, active high
   * - ``m_axis_trig_tvalid``, ``m_axis_trig_tready``, ``m_axis_trig_tdata``,
       ``m_axis_trig_tlast``
     - out, in, out, out
     - 1, 1, 64, 1
     - Trigger records

Reset
-----

From the first rising edge of ``clk`` at which ``rst_n`` is low until reset
ends, no port accepts or offers a transfer: ``s_axis_tready``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_arvalid``, ``m_axi_bready``,
``m_axi_rready``, ``pready``, ``m_axis_trig_tvalid`` and ``irq`` are low. The
first cycle after reset is the first cycle in which ``rst_n`` is high. In that
cycle ``s_axis_tready``, ``m_axi_bready`` and ``m_axi_rready`` are high. An
APB access whose access phase starts in it, or is held through reset, is
taken in that cycle and completes after the wait states of its kind (see
Registers).

Because ``pready`` is driven from a register, an access taken in the cycle
before reset can still complete in the first cycle of reset. The registers
then take their reset values all the same, so such a write is lost.

Reset ends every activity at once. Registers take their reset values, every
counter is zero, ``CTRL.ENABLE`` is 0, the active table bank is 0 and the
table contents are undefined (they are RAMs). Because AXI transactions cannot
be abandoned, the interconnect port must be reset with the block. A read or
write response that arrives after reset anyway has no open burst, so it is
discarded and counted as stray.

Spectrum packets
----------------

A packet carries 8-bit power samples of one spectrum for a run of channels.
It has two header beats and then eight channels per beat. Byte *k* of a beat
is ``tdata[8k+7:8k]``.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 47:0
     - Spectrum index (48 bits)
   * - 0
     - 63:48
     - Beam ID
   * - 1
     - 15:0
     - First channel
   * - 1
     - 31:16
     - Channel count
   * - 1
     - 47:32
     - Flags. Bit 0 (``INVALID``) marks every sample of the packet as
       flagged. The other bits are ignored.
   * - 1
     - 63:48
     - CRC-16 of the header
   * - 2 + *k*
     - 8\ *j* + 7 : 8\ *j*
     - Channel first + 8\ *k* + *j*

The CRC is CRC-16/CCITT-FALSE (polynomial 0x1021, initial value 0xFFFF, no
reflection, no final XOR) over 14 bytes: bytes 0 to 7 of beat 0 and then
bytes 0 to 5 of beat 1, each byte most significant bit first. The check value
of the ASCII string ``123456789`` is 0x29B1.

A packet has exactly ``2 + count / 8`` beats and ``tlast`` is set on its last
beat only. ``s_axis_tready`` is high at all times outside reset, also while
the block is disabled, so the source is never stalled.

A packet is malformed, and is dropped whole, for the first of these reasons
that applies. Each reason has its own counter.

.. list-table::
   :header-rows: 1

   * - Order
     - Reason
     - Counter
   * - 1
     - CRC mismatch
     - ``CRC_ERROR``
   * - 2
     - Beam ID differs from ``BEAM_ID``
     - ``BEAM_ERROR``
   * - 3
     - First channel or count not a multiple of 8, count 0, or first + count
       above ``NUM_CHANNELS``
     - ``RANGE_ERROR``
   * - 4
     - ``tlast`` on a header beat, before the last payload beat, or missing
       on the last payload beat
     - ``LENGTH_ERROR``

A packet that ends on header beat 0 counts as ``LENGTH_ERROR``, because its
CRC cannot be formed. A packet with a length error ends at its ``tlast``.
When ``tlast`` is missing on the expected last beat, every beat up to and
including the next ``tlast`` is discarded. A packet whose first beat is taken
while ``CTRL.ENABLE`` is 0 is accepted and discarded whole without being
counted, also when ``CTRL.ENABLE`` rises before it ends.

Reorder window
--------------

Ingest releases spectra in index order. Every spectrum index leaves it once,
either as data or as a fill, and within a block without gaps.

The 48-bit header index is extended to 64 bits. Ingest keeps the 64-bit
index of the head, the oldest spectrum not yet released. A packet's distance
is ``diff = (index48 - head[47:0]) mod 2^48`` read as a signed 48-bit number,
and its 64-bit index is ``head + diff``. At start the upper 16 bits are zero.

The window holds the spectra head to head + 7. Their samples are kept in a
RAM of 16 slots, slot = low four bits of the index, with a present bit per
8-channel group. A packet that passes the header checks is handled by its
distance.

.. list-table::
   :header-rows: 1

   * - Distance
     - Action
   * - ``diff < 0``
     - Stale. Dropped and counted (``STALE``).
   * - ``0 <= diff <= 7``
     - Admitted unless one of its groups is already present, in which case
       it is dropped whole and counted (``DUPLICATE``).
   * - ``8 <= diff < RESYNC_LIMIT``
     - Spectra are released until the window reaches it. Admitted unless its
       slot is still held (see below).
   * - ``diff >= RESYNC_LIMIT``
     - Restart (see below).

The head is released when all its groups are present, or when the newest
index seen has reached head + 8 or beyond. The newest index seen is the
largest 64-bit index of any packet that passed the header checks and was not
stale, or the pacing clock, whichever is larger. A released spectrum with
every group present or only some groups present is sent to the normalizer,
its missing groups flagged (``INCOMPLETE`` counts the latter). A released
spectrum with no group present is sent as a one-cycle fill marker and counted
(``MISSING``).

A packet is dropped as overflow (``OVERFLOW``) when its slot is still held by
another spectrum that has data and has not been sent on. Spectra are sent on
one at a time at the pace of the normalizer, and they wait in the window while
packets arrive faster than that. The table gives the rates at which no packet
is lost, measured with single-packet spectra and a memory that never stalls
(``make input-rate``). A burst is sent at one beat per cycle after the window
and the pipeline have drained. At 256 channels the normalizer sets the
sustained period. At 1,024 channels the dedispersion stages set it, at
264,200 cycles per block.

.. list-table::
   :header-rows: 1

   * - Size
     - Shortest sustained spectrum period
     - Longest burst
   * - 256 channels
     - 130 cycles
     - 21 spectra
   * - 1,024 channels
     - 1,035 cycles
     - 20 spectra

A restart sends up to two blocks of fills ahead of the new stream: the rest
of the block in progress and the spectra of the new packet's block before it.
The jump at the end of an outage without the pacing clock sends a fill for
every spectrum that it passes, fewer than ``RESYNC_LIMIT`` of them. Fills leave the
window at one per cycle, and a tile of fills passes the normalizer and the
corner turn at up to eight spectra per 15 cycles. The second table gives the
shortest periods at which no packet was lost in a restart near a block end
and in an outage of 770 spectra, measured with the reset ring of 64 tile
slots and the memory of the full-rate target (``make restart-rate``). At 1,024 channels both lie below the sustained
period, so neither costs a packet at a rate that the block sustains.

.. list-table::
   :header-rows: 1

   * - Size
     - Restart near a block end
     - Outage of 770 spectra
   * - 256 channels
     - 151 cycles
     - 138 cycles
   * - 1,024 channels
     - 551 cycles
     - 509 cycles

Every block of fills still takes its time-major tile slots until stage 1 has
finished it and a sequencer descriptor until stage 2 has (see Sequencing), so
the fills of a jump are absorbed only while they fit beside the blocks in
flight. The tiles of block *m* can be claimed only once stage 1 has finished
block *m* + 2 - ``TM_TILES`` / 8, and only once stage 2 has finished block
*m* - 8, and an empty tile needs its claim too. Beyond that the corner turn
waits for the stages, about 126 spectrum times a block at full size, and a
live packet overflows once it has waited about 15 spectrum times in the
window. The slot rule binds up to about 72 tile slots and the descriptor rule
above. Where the outage starts matters: the longest jump without loss falls
by one spectrum for each spectrum later in its block that the outage starts,
once stage 1 is free (from offset 102 at full size, at every offset at 256
channels), so the worst place is an outage whose first missing spectrum lies
at offset 255. There the longest jump is about 32 ``TM_TILES`` - 815 spectra
at full size and 32 ``TM_TILES`` - 706 at 256 channels, and at most about
1,618 and 1,788 spectra. Streams shorter than three whole blocks take longer
jumps, because the first two blocks that stage 1 finishes free no slots.

The third table gives, for each ring, the longest jump (from the last
spectrum sent to the resumed one) that the ring takes at every outage place,
at the full rate (2,097 cycles per spectrum scaled by ``NUM_CHANNELS /
1024``), with ``SPECTRUM_PERIOD`` 0, the memory of the full-rate target and a
silence of 20,000 cycles. Each figure lies 32 spectra below a jump that lost
no packet at offset 255, to cover other seeds of the memory and the places
that were not run. Without tiers that jump is the longest at offset 255, and
one spectrum more lost packets (``make fill-worst``). The runs behind the
figures were made at offset 255 after 600 and 1,200 spectra and at every 16th
offset after 600 to 1,200 spectra, and with every tier on at offset 255 after
300 to 2,092 spectra in steps of 256, because the tier passes repeat every
eight blocks (``make fill-places``, ``make fill-bound``). With every tier on
the margin still falls over longer streams: at 256 channels a jump of 1,303
lost nothing after up to 2,092 spectra and lost packets after 3,628, while the
figure of 1,271 lost nothing after up to 8,236 spectra. The last column
gives whether a restart near a block end lost a packet at the full rate. A
larger ring only loosens the slot rule, so restarts were not run with 128
tile slots.

.. list-table::
   :header-rows: 1

   * - ``TM_TILES``
     - 1,024 channels
     - 256 channels
     - Restart at 1,024 channels
   * - 32
     - 177 spectra
     - 286 spectra
     - loses packets
   * - 48
     - 689 spectra
     - 798 spectra
     - no loss
   * - 64 (reset value)
     - 1,201 spectra
     - 1,310 spectra
     - no loss
   * - 64, every tier enabled
     - 1,071 spectra
     - 1,271 spectra
     - no loss
   * - 128
     - 1,586 spectra
     - 1,756 spectra
     - no loss

With ``SPECTRUM_PERIOD`` 0, ``RESYNC_LIMIT`` must not exceed the figure for
the ``TM_TILES`` in use, and at full size ``TM_TILES`` must be at least 48 for
a restart to cost no packet at the full rate. A restart acts as a jump of up
to 512 spectra, so with 32 tile slots it loses packets at most places, and
with 40 where the outage starts early in its block and the restart packet
lies late in its block. At 256 channels no restart lost a packet with 32 tile
slots. The reset values lie within both limits. With the pacing clock the head
moves on during an outage, and the input resumes without a jump.

The figures hold for one jump at a time. The fills of a jump keep the stages
behind the live stream until about as many live spectra have arrived as the
jump passed, and a second jump in that time meets them in flight. The figures
therefore hold for a jump or restart that comes at least as many spectra
after the previous resume as the previous jump passed, or whose silence lasted
as long as the spectra that it passes take at the full rate, as an outage at
the full rate gives. A jump sooner than that can lose live packets. At the
reset values and full size, two jumps of 1,000 spectra lost up to 192 packets with
the second 500 spectra after the first resume and up to 32 with 700, and none
with 1,000, nor with silences as long as the spectra passed and the second 16
to 300 spectra after the first (``make fill-pairs``).

Within these limits, and with jumps spaced as above, a packet in index order
overflows only when memory back-pressure stalls the normalizer. A packet that
jumps ahead overflows when the spectrum 16 before it has not yet been sent on,
so the shortest jump that overflows grows with the spectrum period. For a packet sent at once after the
previous one, it was 9 spectra past the previous one at 256 channels and 130
cycles per spectrum, and 16 at 524 cycles. At 1,024 channels it was 16 at
1,035 and at 2,097 cycles. Packets are written to the window while the release
runs, so a jump over empty spectra costs no packet.

A packet's outcome (admitted, stale, duplicate, overflow or restart) and the
raise of the newest index take effect when the packet ends correctly, so a
packet with a length error counts only ``LENGTH_ERROR``. Distances are
measured from ``max(head, newest - 7)``, because spectra that the newest index
has passed count as released while their release runs. A packet whose
spectrum is released while the packet arrives counts as stale. A repeated
packet of a complete spectrum that arrives while that spectrum is being
released may count as duplicate or as stale, so only the sum of the two
counters is exact for it.

**Pacing clock.** When ``SPECTRUM_PERIOD`` is not 0, a cycle counter restarts
whenever a packet raises the newest index seen, in the cycle after the one in
which the packet's ``tlast`` is taken. Each time ``SPECTRUM_PERIOD`` cycles
have passed since the restart or the last firing, the newest index seen is
raised by one. During an input outage the head therefore keeps moving at the
programmed spectrum rate, trailing by eight spectra, and the pipeline keeps
releasing blocks and their candidates. Program it slightly longer than the
true spectrum time. With 0, release waits for packets.

**Start and restart.** The first admitted packet after ``CTRL.ENABLE`` rises
starts the stream at the first spectrum of its block, so the spectra before
the packet are fills unless their packets arrive while they are in the window.
A restart happens for a packet with ``diff >= RESYNC_LIMIT`` and after more
than ``STALE_LIMIT`` stale packets in a row. The block in progress is first completed: its spectra with data are
sent, and the rest, up to the block's end, are fills. The stream then starts
again at the first spectrum of the new packet's block, as at start, and
``RESYNC`` counts the event. A packet that causes a restart by its distance is
admitted as the first packet of the new stream when its slot holds no data,
and counted as overflow otherwise. When no block is in progress, such a packet is
written into the slot that the restart empties. If it then ends with a length
error, the restart does not happen and the groups that its header names are
cleared in that slot, because no spare slot keeps the old samples. The
spectrum held there is released with those groups missing, or as a fill when
no group is left. The stale packet that ends a stale run
counts as stale and is not admitted, and the stream restarts at its block.
When no spectrum of the head's block has been released yet, no block is in
progress, so the window is emptied and the jump happens at once. The first spectrum of a started or restarted
block carries the restart mark, which sets the history start (see
Sequencing).

**Disable.** When ``CTRL.ENABLE`` is cleared, intake stops at the next packet
boundary. The block in progress is completed as at a restart, the blocks in
flight finish, and ``STATUS.IDLE`` is set once the pipeline is empty and no
AXI transaction is outstanding.

Normalization
-------------

Each sample *x* (unsigned 8 bits) of channel *c* becomes a signed 8-bit value
*n*. The normalizer keeps per channel a mean accumulator *M* (unsigned Q8.20,
28 bits), a variance accumulator *V* (unsigned Q16.20, 36 bits), a gain *g*
(unsigned, 20 bits), a warm-up count *w* (0 to 64) and a seeded bit. The mean
``m = floor(M / 4096)`` (Q8.8) and the variance ``v = floor(V / 4096)``
(Q16.8) are the values used below. The seeded bits are cleared when
``CTRL.ENABLE`` rises. State persists across restarts.

A sample is flagged when its group is missing, its packet has ``INVALID`` set,
the channel is set in the channel mask of the spectrum's table bank, or
``x >= SAT_LEVEL`` (counted as ``SATURATED`` when the sample is otherwise
usable). A flagged sample gives ``n = 0`` and changes no state.

An unflagged sample of an unseeded channel seeds it: ``M = 2^20 x``,
``V = 4096 SEED_VAR``, ``g = G(SEED_VAR)``, ``w = 1``. It gives ``n = 0``.

For an unflagged sample of a seeded channel:

1. ``d = 256 x - m`` (signed).
2. The sample is clipped when ``w = 64`` and ``4 d^2 > CLIP_SQ * v * 256``.
3. ``r = sat127((d * g + 2^19) >>> 20)``, where ``>>>`` is an arithmetic shift
   (floor) and ``sat127`` limits to -127 ... 127.
4. A clipped sample gives ``n = 0`` and is counted (``CLIPPED``). Otherwise
   ``n = r``.
5. An unclipped sample updates the state with the step shift *a*:
   ``M' = M + d * 2^(12 - a)``,
   ``V' = clamp(V + ((d^2 >> 8) - v) * 2^(12 - a), 0, 2^36 - 1)``,
   ``g' = G(floor(V' / 4096))``, ``w' = min(64, w + 1)``.
   The step shift is ``a = A`` when ``w = 64`` and
   ``a = min(A, floor(log2 w) + 1)`` below, with ``A = min(ALPHA_SHIFT, 12)``.

The accumulators hold 12 bits below the Q8.8 and Q16.8 values, so every update
is exact for ``ALPHA_SHIFT`` up to 12 and the mean settles on the true mean.
A right shift of ``d`` instead would round every step down and leave the mean
low by up to ``2^A`` in Q8.8, which at the slow settings shifts the
dedispersed series from block to block. During warm-up the step follows the
sample count, so a channel reaches its running mean after 64 samples rather
than after ``2^A``.

The reset value of ``ALPHA_SHIFT`` is 6, a time constant of 64 spectra. A
running mean follows part of every pulse and gives it back as a dip of the
same area after it. At this setting a 64-sample pulse at S/N 100 puts 37% of
its area as a dip into the following block, which moves that block's boxcar
mean by up to 1.3 sigma. The boxcar search holds the mean it takes from a block
to a range near zero (see Statistics), so the dip lifts the block after it by
about 2 in S/N at most, and raises no false candidate there. A slower setting
spreads the dip over many blocks, but the mean then no longer takes out the
slow part of the sweep of a pulse in other DM trials. With 100 pulses of
S/N 10 or more at full size, settings of 8, 9, 10 and 12 gave 3, 4, 4 and 6
candidates above S/N 8 that match no pulse, against 0 at 6 and the limit of 2.
The reset value therefore keeps the search within that limit. Set 12 where
single bright pulses matter more than faint ones.

The gain function targets 16 output units per standard deviation. Let
``v^`` be *v* with every bit below its eight most significant bits cleared,
counting from its leading one (``v^ = v`` for ``v < 256``). Then
``G(v) = min(2^20 - 1, floor(2^20 / sqrt(v^)))`` and ``G(0) = 2^20 - 1``.

**Reseeding.** When a seeded channel had at least 16 unflagged samples in a
tile and every one of them was clipped, the channel becomes unseeded at the
end of the tile, so its next unflagged sample seeds it again. Each such event
is counted (``RESEED``).

**Tile statistic.** Over the 32 spectra of a tile, the normalizer sums, per
channel, the values *r* of its unflagged samples of seeded channels (before
the clip sets *n* to 0): the count *k*, ``S2 = sum r^2`` and
``S4 = sum r^4``. At the end of the tile the channel is masked for the whole
tile when ``k < 16``, when ``KURT_HIGH != 0`` and
``16 k S4 > KURT_HIGH * S2^2``, or when ``16 k S4 < KURT_LOW * S2^2``.
``KURT_HIGH`` and ``KURT_LOW`` are unsigned Q4.4. Each masked channel-tile is
counted (``KURTOSIS``). A tile whose 32 spectra are all fills has ``k = 0``
in every channel, so ``KURTOSIS`` rises by ``NUM_CHANNELS`` at once when its
last fill leaves the normalizer, and no pass over its channels is made.

**Zero-DM test.** Per spectrum, ``Z`` is the sum of the output values *n* and
*k* the number of unflagged samples of seeded channels. The spectrum is
masked when ``ZERO_DM_SQ != 0``, ``Z > 0`` and
``4 Z^2 > ZERO_DM_SQ * k * 256`` (``ZERO_DM_SQ`` is Q6.2). Each masked spectrum
is counted (``ZERO_DM``).

Corner turn and the time-major ring
-----------------------------------

Tiles are written to the time-major ring in spectrum order, one tile slot per
tile. Tile slots are used in turn, from slot 0 after reset, and wrap after
``TM_TILES`` slots. The beat for channel *c* of tile slot *p* is at byte
address ``TM_BASE + 32 (p * NUM_CHANNELS + c)``. Its byte *s* is the sample of
the tile's spectrum *s*. A sample reads as 0 when its spectrum is masked (a
fill or a zero-DM spectrum) or its channel is masked for the tile by the tile
statistic.

Each tile is written as runs of 8 beats in channel order, every run tagged
with the tile slot. A run is requested only when all its beats are ready, so
its data beats are offered from the cycle after the request is taken until its
last beat, with no gap. The tile is done when the acknowledged beats of its
runs add up to ``NUM_CHANNELS``, and it is failed when any of them failed.

A tile whose 32 spectra are all masked spectra is empty, because every one of
its samples reads as 0. An empty tile takes its tile slot like any other tile
but no run of it is written, so the ring keeps whatever the slot held before.
It is done once the tiles before it are done, and it is never failed. Stage 1
reads an empty tile as zeros without reading the ring (see Consequences of
errors under Memory port). When a tier is enabled for the tile, the corner
turn hands the tier unit one beat that stands for the whole tile, and the
tier unit writes no part of it on its own (see Tier time-major rings). An
empty tile therefore costs the memory port nothing, so the fills of a restart
or of a jump over an outage pass the corner turn as fast as the normalizer
sends them.

Delay tables
------------

The delay of channel *c* in DM trial *D* is split into a stage-1 term with
subband ``s = c / 32`` and coarse DM ``d = D / 16``, and a stage-2 term. All
factors are unsigned 16-bit table entries and every product is rounded half
up with 16 fraction bits.

.. list-table::
   :header-rows: 1

   * - Term
     - Formula
   * - Stage 1
     - ``delta1(c, d) = min(511, (DMC[d] * K1[c] + 2^15) >> 16)``
   * - Stage 2, raw
     - ``u(s, D) = min(7936, (DMF[D] * K2[s] + 2^15) >> 16)``
   * - Top of group
     - ``top(s, d) = u(s, 16 d + 15)``
   * - Stage 2
     - ``delta2(s, D) = min(top(s, d), max(top(s, d) - 128, u(s, D)))``

K1 of the lowest channel of each subband and K2 of subband 0 are normally 0,
and DMF is normally ascending. Whenever a ``min`` or ``max`` above changes a
value, the sticky fault ``TABLE`` is set, and each stage that clamped one of
its terms for a block counts the block once in ``TABLE_CLAMP`` (stage 1 for
``delta1``, stage 2 for ``u``, ``top`` and ``delta2``).

Stage 1
-------

For block *N* starting at index *I*, subband *s*, coarse DM *d* and
``t = 0 ... 255``::

  S1[d][s](I + t) = sum over the 32 channels c of s of TM(c, I + t - delta1(c, d))

TM is the time-major sample, and ``TM(c, i) = 0`` for ``i < H``, the history
start. The sum is exact in 16-bit two's complement.

Stage-1 sums go to the stage-1 ring. It holds ``NUM_COARSE * NUM_SUBBANDS``
streams, stream ``d * NUM_SUBBANDS + s``, each of ``S1_BLOCKS`` block slots of
16 beats. Block slots are used in turn from slot 0 after reset. Stream *q*
starts at ``S1_BASE + 512 q S1_BLOCKS``. Beat *b* of a block slot holds the
sums for ``t = 16 b ... 16 b + 15``, sum *j* in bits ``16 j + 15 : 16 j``.

Stage 2
-------

For block *N* at index *I*, DM trial *D* and ``t = 0 ... 255``::

  DD[D](I + t) = sum over subbands s of S1[D / 16][s](I + t - delta2(s, D))

The sum is exact in 18-bit two's complement. A dedispersed sample is flagged,
and its value is 0, when:

* ``I + t - max_s delta2(s, D) - 511 < H``, because part of its sweep may lie
  before the history start;
* a read of its coarse group's window for the block returned an error or
  timed out, or one of the group's windows reads a poisoned stage-1 block
  slot, one whose write failed or whose sums stage 1 built from a failed
  time-major read (see the memory port);
* more than ``MASK_FRAC / 256`` of the spectra ``I + t - S ... I + t`` are
  masked spectra, with ``S = max_s delta2(s, D)``, that is
  ``256 M > MASK_FRAC (S + 1)`` with *M* the number of masked spectra among
  them. A masked spectrum is a fill or a zero-DM spectrum, and spectra before
  the history start count as not masked.

For each subband of a coarse group, stage 2 reads exactly the beats that hold
the group's window: 24 beats when ``I - top(s, d)`` is a multiple of 16, and
25 otherwise. A read error or timeout on a beat therefore always lies in the
window. Only the sums of the window up to ``I + 255`` count when the window is
checked for a poisoned slot. The rest lies ahead of stage 1's write position
and is never used by a sample.

Every sample of trial *D*, flagged or not, carries the sweep of the trial in
its field ``sweep``. The sweep is the total delay of the highest channel::

  sweep(D) = delta1(NUM_CHANNELS - 1, D / 16) + delta2(NUM_SUBBANDS - 1, D)

Both terms are formed with the tables of the block's bank and the clamps of
the delay tables, so the sweep is at most 8,447. A clamp of the ``delta1`` term
is counted in ``TABLE_CLAMP`` by stage 1 only. The boxcar search passes the
sweep of its trial to clustering with every hit.

Boxcar search
-------------

Samples arrive DM by DM and in time order. For each DM trial the last 63
samples of the previous block, with their flags, continue the series, so
boxcars cross block boundaries. A block starts the stream when it is the first
after reset or its first index is not 256 above the previous block's. At such
a block every DM trial's history is flagged and its statistics in use are not
valid. The boxcar of width ``w`` in {1, 2, 4, 8, 16, 32, 64} ending at
sample *t* is ``B_w(t) = x(t) + ... + x(t - w + 1)``. It is valid when none of
its samples is flagged.

Each DM trial has statistics in use, taken from the previous block: mean
``mu`` (signed Q.8), ``sigma`` (unsigned Q.8) and a valid bit. With
``rt = {4096, 5793, 8192, 11585, 16384, 23170, 32768}`` (``round(4096 sqrt w)``)
and ``irt = {65536, 46341, 32768, 23170, 16384, 11585, 8192}``
(``round(65536 / sqrt w)``), a sample's hit is found as follows.

1. ``Div_w = floor(sigma * rt_w / 4096)`` and
   ``Th_w = w * mu + floor(T_w * Div_w / 256)``, where ``T_w`` is the
   threshold table entry (unsigned Q8.8) of the block's table bank.
2. Width *w* passes when ``B_w`` is valid and ``256 B_w > Th_w``.
3. Of the widths that pass, the one with the largest
   ``(256 B_w - w mu) * irt_w`` is the hit, the smallest width on a tie.
4. ``S/N = min(65535, floor((256 B_w - w mu) * 256 / Div_w))``, unsigned Q8.8.

A DM trial whose statistics are not valid raises no hit. Each hit is counted
(``HITS``).

Every hit carries the sweep of its DM trial (``sweep``), which stage 2 gives
with each of the trial's samples, so that clustering can follow a pulse along
its sweep. A DM_END record carries the sweep of the trial that ends, and a
BLOCK_END record carries 0.

**Statistics.** During a block each unflagged sample is accumulated into
``n``, ``S1 = sum x`` and ``S2 = sum x^2`` when the clip is off, or when
``16 |256 x - mu| <= BXS_CLIP * sigma`` (``BXS_CLIP`` is Q4.4). An unflagged
sample outside the clip increments ``n_out`` instead. The clip is off for a
block when the statistics in use are not valid, or when the previous block
had ``256 n_out > OUT_FRAC * (n + n_out)``. A rise in the noise pushes samples
out of the clip, and the statistics of the block after it then follow the new
noise. The dip after a bright pulse can turn the clip off as well, and the
range below then holds its mean.

At the end of the DM trial's block the block's own statistics are:

* ``mu_b = sgn(S1) floor((256 |S1| + floor(n / 2)) / n)``;
* ``var = floor(16 (n S2 - S1^2) / n^2)``;
* ``sigma = floor(sqrt(4096 var))``;
* valid when ``n > 0``, ``n >= BXS_MIN_COUNT`` and ``sigma > 0``. With a smaller count no
  mean or sigma is formed.

The next statistics take this sigma and valid bit as they are. Their mean is
``mu_b`` when the statistics in use are not valid. When they are valid, the
next mean is ``mu_b`` held to a range that runs from zero to the mean in use
``mu`` and is widened on both sides by a quarter of the sigma in use:

* ``L = floor(sigma / 4)``, with sigma in use;
* ``hi = max(mu, 0) + L`` and ``lo = min(mu, 0) - L``;
* ``mu_next = min(max(mu_b, lo), hi)``.

All values are integers in Q.8, so a mean exactly at ``hi`` or ``lo`` is taken
as it is. When the block's statistics are not valid, the next mean and sigma
are 0 and not valid. The quarter is fixed, and no register changes it.

The normalizer removes the baseline of every channel, so the mean of a DM
trial stays close to zero. The dip that the normalizer leaves after a bright
pulse (see Normalization), or the sweep of the pulse in other trials, moves
the block mean away from zero for one block only, by up to 1.3 sigma at the
reset value of ``ALPHA_SHIFT``. Taken whole, such a mean lifts every width-64
boxcar of the next block by up to 6.8 in S/N, and the range keeps the lift to
about 2. A mean that returns towards zero is taken at once, so statistics that
a storm or a pulse has pushed away from zero recover with the first block
whose mean is back. Sigma is not limited and still follows a rise in the noise
within one block.

**After a storm veto.** The spectra of a block that clustering vetoes for a
storm (see Veto span) keep reaching the series of DM trial *d* until
``E + S(d)``, where ``E`` is the last index of that block. Broadband
impulses leave a plateau there, which the held mean cannot follow. The boxcar
search therefore keeps the span of the last storm veto, ``E`` and a valid bit,
which it learns when clustering releases the vetoed block. Stage 2 starts a
block only after clustering has released the block before it (see
Sequencing), so the span of a storm veto of block *N* is known from block
*N* + 1 on. In every later block *M* of the same stream whose samples of
trial *d* reach a vetoed spectrum, that is when ``I_M - S(d) <= E``, the next
mean of trial *d* is ``mu_b`` as it is, not held to the range. The sigma,
the valid bit and the clip rules do not change. The statistics formed from
the vetoed block itself are held as usual, because the veto is not known while
they are formed. A later storm veto moves ``E``. A block that starts the
stream clears the span, and so does reset. An overflow veto leaves it as it
is.

Clustering
----------

Hits arrive in DM order and in time order within a DM. Each hit carries its
DM trial *d*, its time *i* (the index of the last sample of its boxcar), its
width *w* in samples, its S/N and the sweep of its trial::

  S(d) = delta1(NUM_CHANNELS - 1, d / 16) + delta2(NUM_SUBBANDS - 1, d)

``S(d)`` is the delay of the trial's top channel and is at most 8,447. A
pulse at trial *p* whose lowest-frequency end arrives at *t* is smeared in a
lower trial *d* < *p* from ``t - (S(p) - S(d))`` to *t*, and in a higher trial
*d* > *p* from *t* to ``t + (S(d) - S(p))``. Clustering follows this sweep.

A cluster keeps its peak hit (the hit with the largest S/N, the first to
arrive on a tie) with its trial *p*, time ``tp``, width ``wp`` and sweep
``Sp``. It also keeps its DM range, its time range, its hit count and
``sweep_high``, the sweep of the hit that opened the cluster or last raised
``dm_high``. At most 32 clusters are open. The sweep window of a cluster for
a hit, with ``W = max(w, wp)``, is::

  lo = tp - max(0, Sp - S(d)) - DELTA_T - W
  hi = tp + max(0, S(d) - Sp) + DELTA_T + W

A cluster covers a hit when ``dm_low - DELTA_DM <= d <= dm_high + DELTA_DM``
and the hit lies in the sweep window or near the time range, that is when
``lo <= i <= hi`` or ``time_low - DELTA_T <= i <= time_high + DELTA_T``. The
time range keeps the hits of a trial together when they run without a gap
past the window of the peak, as the hits of a bright pulse do, and the window
adds the sweep of the trials on either side of the peak's.

For each hit of block *N* at index *I*:

1. It joins the lowest-numbered open cluster that covers it. The hit widens
   the cluster's DM and time ranges and is counted in its hits. When its S/N
   is larger than the peak's, it becomes the peak. When it raises
   ``dm_high``, ``sweep_high`` becomes ``S(d)``.
2. Otherwise, when an entry of the short list covers it, it is absorbed and
   counted (``ABSORBED``). The first such entry in the order of the short list
   absorbs it. An entry covers a hit as a cluster does, with the DM range,
   time range and peak that its cluster had when it closed. Absorbing changes
   nothing in the entry, so an entry never grows.
3. Otherwise it opens a cluster in the lowest free slot, with the hit as its
   peak and both ranges on the hit. With no slot free the block is vetoed for
   overflow.

After the hits of each DM trial *D*, every open cluster with
``D > dm_high + DELTA_DM`` closes, and at the end of the block's scan every
open cluster closes. A closing cluster whose peak hit lies in block *N*
(peak index ``>= I``) and whose time range reaches within ``DELTA_T`` of the
block end (``time_high + DELTA_T >= I + 256``) is carried: it is not queued,
it keeps its slot, which no new cluster may take for the rest of the scan,
and it opens again in that slot at the start of the next block's scan. Every
other closing cluster enters the candidate queue (32 entries; more vetoes the
block for overflow). Clusters that close on the same record close in slot
order. A carried cluster is carried again only when a hit of the next block
has become its peak, so a candidate leaves at the latest with the block after
the one that holds its peak. When a block starts the stream, clusters carried
into it are queued at the start of its scan, in slot order, with the carried
flag, and are not opened again, and its short list is empty.

After the block's last DM, the block is released: its queued candidates, in
the order they closed, or one veto record when the block is vetoed. A block
is vetoed for overflow, or for a storm when more than ``STORM_LIMIT`` events
are counted in its scan. A hit that opens a cluster is an event, and so is a
hit that would open one but finds no free slot. Clusters carried into the
block are not counted. Every hit of a DM trial's scan, whether it joins, opens
or is absorbed, is also followed to find two more kinds of event:

* Its width is 8 samples or less and it lies more than ``DELTA_T`` after the
  previous hit of width 8 or less of the trial. A trial's first hit of width
  8 or less in a block's scan is no such event.
* It lies within ``DELTA_T`` of the previous hit of the trial, and 224
  samples (the run span) or more after the first hit of the current run. It
  then starts a new run. A hit more than ``DELTA_T`` after the previous hit
  also starts a new run, and the first hit of a trial starts the first. The
  runs also follow the span hits of an absorbing block (see Veto span).

Such an event is counted unless its hit is absorbed or joins a carried
cluster, because that hit continues an event that began in an earlier block.
A hit counts once, even when it is an event in more than one way. A vetoed
block carries no cluster. The clusters that it would carry go to the short
list of the next block instead. The candidate fault flag is set when one of
its hits, or any record of the releasing block, had ``fault`` set, and a veto
record carries the block's fault. While the previous block is still
releasing, clustering stalls rather than vetoes. Each veto is counted
(``VETO``).

**Short list.** The short list during block *N* + 1 holds, in this order:

1. the clusters queued in block *N*, in the order they were queued;
2. the entries of block *N*'s short list whose reach
   ``tp + max(0, sweep_high - Sp) + DELTA_T + 64`` is ``I + 256`` or more,
   in their order, leaving out the entries that came from a vetoed block;
3. when block *N* is vetoed, the clusters it would have carried, in slot
   order.

It holds at most 32 entries, and the ones past the 32nd are dropped. An entry
that comes from a vetoed block, that is a cluster queued in it or one it
would have carried, stays in the short list of the next block only, whatever
its reach. The clusters queued at the start of a block that starts the stream
belong to the stream before it and are not listed.

The reach is the high end of the cluster's window in its top trial,
``dm_high``, for the widest boxcar. A bright
pulse keeps raising hits in DM trials above its own after its cluster has
been released, up to ``S(d) - Sp`` after its peak, which can be many blocks
at full size. Its short-list entry absorbs them for as long as its reach
runs, and because an entry never grows, it cannot drift towards a later
pulse. The sweep also runs ahead of the pulse. In a DM trial below the
pulse's, its high-frequency channels add up before the pulse's own index, up
to ``Sp - S(d)`` earlier. These hits rise in S/N towards the pulse and reach
it across blocks. A cluster is therefore carried for as long as its peak
moves into each new block, and because its window reaches later in each
trial above the peak's by the longer sweep of that trial, the part of the
sweep that falls into the next block joins it. In each trial below the
pulse's, the hits ahead of it run without a gap from the start of that
trial's sweep to the block end. They join one cluster by its time range even
where they lie far before its peak, so its time range reaches the block end
and it is carried. One candidate is released with the pulse as its peak. Because every carry needs a new peak, no cluster is carried
without end, but one whose S/N keeps rising slowly can reach back further
than the 16-bit earliest hit time of its record, which then saturates.

The reach follows the window only. The time range of an entry lies before
every block in which the entry is listed, so it covers hits only in the first
``DELTA_T`` samples of the first block that lists it, and it needs no reach of
its own.

A train of broadband impulses is a pulse at DM 0 whose sweep fills the
higher trials of the following blocks, by up to ``S(d)`` after each impulse.
Its clusters, from a vetoed block, absorb that sweep in the next block. They
are not kept longer, because their windows span every trial for as long as
the sweep lasts and would absorb a real pulse placed there.

**Veto span.** A block vetoed for a storm keeps raising hits after its end,
in every DM trial whose sweep reaches back into it, until the boxcar
statistics have followed the plateau (see Boxcar search). Clustering
therefore keeps the span of the last storm veto: ``E``, the last index of the
vetoed block, and the number of absorbing blocks left. A block is vetoed for
a storm when its event count passes ``STORM_LIMIT``, also when it overflows
as well. Its veto sets ``E`` and makes the next two blocks of the stream the
absorbing blocks. A storm veto of an absorbing block moves ``E`` to its own
end and starts two absorbing blocks again. A block that starts the stream
clears the span, and so does reset. An overflow veto alone sets no span and
leaves a span already set as it is.

A hit at trial *d*, time *i* and width *w* is a span hit when its boxcar
holds a vetoed spectrum::

  i - S(d) - w + 1 <= E

and it lies in an absorbing block, or in any later block of the same stream
when its trial's sweep is shorter than ten blocks, ``S(d) < 2560``
(``SPAN_SWEEP``).

The span test comes before every other step. A span hit is absorbed and
counted (``SPAN``). It joins no cluster and no short-list entry, opens no
cluster, never becomes a peak, is not counted in ``ABSORBED`` and is never
a storm event itself. It is followed for the runs of its trial, though: a
span hit starts the trial's run when no run is open within ``DELTA_T``, and
otherwise extends the run without splitting it. A later hit of the trial
that is not a span hit therefore splits the run when it lies within
``DELTA_T`` of the previous hit and 224 samples or more after the run's
first hit, which may be a span hit, so a storm that goes on past the span is
still counted. Span hits are not followed for narrow hits, so narrow noise
on the plateau adds no event after them. A span hit counts in the block's hit
count of a veto record, and its ``fault`` bit counts for the block's fault as
any record's does. The test is made for each hit on its own, so a wide hit
late in a trial can be a span hit after narrower hits of the trial that were
not. Without a storm veto in the stream no hit is a span hit, and past the
absorbing blocks only the hits of trials with a short sweep can be.

The plateau that a storm of broadband impulses leaves in trial *d* rises from
the end of the vetoed block until ``E + S(d)`` and then falls, because the
channels of a sweep lie closer together in delay towards its end. The shorter
the sweep, the steeper the rise. From the second block after the veto on, the
statistics in use are formed unheld from the block before (see Boxcar
search), so they follow the plateau one block late. A width-64 boxcar at the
end of a block then lies above the mean in use by about one and a half
blocks of rise, which raises hits where the plateau rises by more than about
half a sigma per block. In a trial whose sweep is ten blocks or longer the
plateau rises slowly enough, so a pulse three blocks after a storm in such a
trial is searched on statistics that have followed it, and the trial absorbs
in the two absorbing blocks only. A trial with a shorter sweep absorbs for
the whole of its sweep, at most ten blocks after the storm. A pulse in such a
trial whose boxcar holds a vetoed spectrum is absorbed with the plateau.

**Offsets.** Clustering holds times as signed offsets from *I*, the first
index of the block being scanned, in 16 bits. The peak of a short-list entry
lies at most 8,766 samples before *I* (a reach of 8,447 + 255 + 64), the
peak of an open cluster at most 256 before it, and window bounds lie between
-17,532 and 9,021, so no offset the rule forms saturates, and the comparisons
are exact. Only the earliest hit time of a cluster has a floor, 65,536
samples before *I*, which lies beyond the reach of its 16-bit record field.

The storm measure counts separate events in each DM trial, not hits or
clusters. One pulse of S/N 100 and width 64 raises over 12,000 hits in a block
at full size, while a block whose noise is twice the sigma of its statistics
raises only a few hundred, so no hit count separates them. The scattered hits
of a noisy block join a few clusters, and such a block opens only 10 to 12
clusters. A sparse storm, with one hit in each of many trials, still opens
many clusters. A dense one raises short hits, mostly of width 8 or less,
scattered in time within each trial, and each of them is an event. A pulse
crosses each DM trial once. Its hits near the threshold break into several
runs, but these are wide where the pulse is wide, and a narrow pulse gives few
of them (8 events for six pulses of S/N 12 in the top DM trials, 11 with the
clusters they open). Its runs in one trial last at most about 190 samples. A
train of broadband impulses raises runs that last the whole block in every
trial, and the run span splits each of them once. The default limit of 16
lies between the two groups.

The figures below are the events counted on the hit stream of the top-level
tests, at seeds 1 and 2 at the reduced size (256 channels, 128 DM trials) and
seed 1 at full size, on the stormy block or on every block that holds a
bright pulse.

.. list-table::
   :header-rows: 1

   * - Block
     - Reduced size
     - Full size
   * - Pulse of S/N 100, width 64, DM trials 2, middle and top
     - 1 or less
     - 3 or less (DM trials 2 and 512)
   * - Pulse of S/N 12, width 8, three blocks after a storm
     - 3 or less
     - 1
   * - Six pulses of S/N 12, widths 1 to 32, DM trials 112 to 127
     - 11, 2, 3
     -
   * - Pulses of S/N 16 straddling block ends
     - 1 or less
     -
   * - Input noise three times higher (``storm_sigma``)
     - 83, 213
     - 56
   * - Input noise three times higher from a block start (``noise_step``)
     - 24
     -
   * - 200 broadband impulses of 3 sigma per channel (``storm_impulse``)
     - 129, 129
     - 125

At full size the sweep of a bright pulse in the DM trials above its own runs
on into the next block, where its hits join the carried cluster and break into
runs of up to a whole block (20 of them split at the run span in the block
after the pulse in DM trial 2). Hits that continue an earlier event are
therefore not counted.

Candidate and trigger records
-----------------------------

Every released candidate and veto record takes the next sequence number (0
after reset), also a record that is then dropped for a full ring or a full
trigger FIFO, and becomes a 32-byte record in the host ring and a trigger
record. Byte order is little-endian.

.. list-table::
   :header-rows: 1

   * - Bytes
     - Field
   * - 0 to 7
     - Peak index: the time of the peak hit (for a veto, the block's first
       index)
   * - 8 to 9
     - DM trial of the peak hit
   * - 10
     - Width of the peak hit in samples (1 to 64)
   * - 11
     - Flags: bit 0 veto, bit 1 carried (the cluster was carried into the
       block that releases it), bit 2 memory fault in the block, bit 3 storm,
       bit 4 overflow
   * - 12 to 13
     - S/N of the peak hit, Q8.8
   * - 14 to 15
     - Hit count, saturating (for a veto, the block's hit count, absorbed hits
       included)
   * - 16 to 17, 18 to 19
     - Lowest and highest DM trial of the cluster
   * - 20 to 21, 22 to 23
     - Earliest and latest hit time, signed, relative to the peak index,
       saturating
   * - 24 to 27
     - Sequence number
   * - 28 to 31
     - Zero

A veto record has zero DM, width, S/N and ranges.

**Host ring.** Record slot *k* is at ``CAND_BASE + 32 k`` for
``k = 0 ... CAND_RECORDS - 1``. The engine writes slots in order from
``CAND_WRITE_INDEX`` and advances that register once a record's write response
has returned, in record order, also after an error response (the host sees the
missing sequence number). A record is dropped and counted (``RING_FULL``) when
writing it would make the write index equal to ``CAND_READ_INDEX``, that is
when the ring holds ``CAND_RECORDS - 1`` records. The host advances
``CAND_READ_INDEX`` after reading.

**Trigger records.** Each record is two beats on ``m_axis_trig``, ``tlast``
on the second. Records wait in a 16-record FIFO. A record that finds 16 records in
the FIFO at the start of its cycle is dropped and counted (``TRIGGER_DROP``),
so the port never stalls the engine.

.. list-table::
   :header-rows: 1

   * - Beat
     - Bits
     - Field
   * - 0
     - 63:0
     - Peak index
   * - 1
     - 15:0, 23:16, 31:24, 47:32, 63:48
     - DM trial, width, flags, S/N, sequence number bits 15:0

**Interrupt coalescing.** ``IRQ_STATUS.CAND`` is set when the number of records
committed since it was last set reaches ``IRQ_COUNT`` (0 counts as 1), or when
at least one record is pending and ``IRQ_TIME`` is not 0 and the oldest
pending record has waited ``IRQ_TIME`` cycles. The bit is set one cycle after
the ``CAND_WRITE_INDEX`` update that reaches ``IRQ_COUNT``, or ``IRQ_TIME + 1``
cycles after the update that committed the oldest pending record.

Memory port
-----------

The engine is the only AXI4 master of the block. Every burst is INCR
(``AxBURST = 01``) of 32-byte beats (``AxSIZE = 5``), 1 to 8 beats long, at a
beat-aligned address, and never crosses a 4 KB boundary. ``AxCACHE`` is 0011,
``AxPROT`` is 000 and ``WSTRB`` is all ones.
While ``WVALID`` is low, ``WSTRB`` is 0.

Read bursts use IDs 0 to 15 and write bursts IDs 0 to 7. An ID has at most one
burst outstanding, so at most 16 reads and 8 writes are outstanding.
Responses with different IDs may return in any order and read beats of
different IDs may interleave. ``RREADY`` and ``BREADY`` are always high
outside reset. Beats of a read burst are counted by ID; ``RLAST`` is not used.
W beats follow the order of their AW transfers and a burst's AW is issued only
once its data is staged.

Requests are served one run at a time in each direction. Reads are taken in
the order stage 2, stage 1, and writes in the order output, corner turn,
stage 1. A request that has waited ``STARVE_LIMIT`` cycles or more is served
ahead of the others. When both read requests have waited that long, stage 1
is served first. Write requests that have waited that long are served in the
order, each once, before any of them is served again, so such a request waits
for at most one run of each other write client. A new ``STARVE_LIMIT`` takes
effect one cycle after it is written.

The engine serves three rings.

.. list-table::
   :header-rows: 1

   * - Ring
     - Streams
     - Stream size
     - Writer
     - Reader
   * - Time-major
     - 1, at ``TM_BASE``
     - ``TM_TILES * NUM_CHANNELS`` beats
     - Corner turn
     - Stage 1
   * - Stage-1 sums
     - ``NUM_COARSE * NUM_SUBBANDS``, stream *q* at
       ``S1_BASE + 512 q S1_BLOCKS``
     - ``16 S1_BLOCKS`` beats
     - Stage 1
     - Stage 2
   * - Candidates
     - 1, at ``CAND_BASE``
     - ``CAND_RECORDS`` beats
     - Output
     - Host

A run of beats that reaches the end of its stream continues at the start of
the same stream, never in the next stream.

**Errors.** A read beat with ``RRESP`` other than OKAY is delivered as zero
and flagged, and sets the sticky fault ``RRESP``, counted per beat
(``RRESP_ERROR``). A write response other than OKAY sets ``BRESP``, counted
per burst (``BRESP_ERROR``). A response whose ID has no open burst is
discarded and counted (``STRAY``, fault ``STRAY``).

**Timeout.** When ``MEM_TIMEOUT`` is not 0, a burst outstanding for more than
``MEM_TIMEOUT`` cycles is completed to its client as an error: the beats of a
read not yet returned are delivered as zero and flagged, and a write is
acknowledged as failed. It is counted (``TIMEOUT``) and sets the fault
``TIMEOUT``. Its ID is quarantined until the late response arrives, which is
then discarded without being counted as stray. With every ID of a direction
quarantined, new requests of that direction fail at once and set the fault
``QUARANTINE``. The time of a burst is counted from its address handshake, against the value ``MEM_TIMEOUT`` had
at that handshake. A request that fails at once still completes burst by
burst: each burst of a read is delivered as zero flagged beats, and each burst
of a write takes its data beats from the client and is acknowledged as failed.
No AXI transaction is issued for it. ``TIMEOUT`` and ``STRAY`` events raised by
both directions in one cycle are counted over the following cycles.

**Consequences of errors.** A failed time-major write makes stage 1 treat that
tile's channels as zero: every channel of the tile slot reads as zero, also
the channels of the tile's bursts that succeeded, in each block whose sums
reach the tile. Stage 1 treats an empty tile the same way, without the fault:
it is read as zeros and not from the ring.

A stage-1 block slot, the slot of one stream (one coarse DM and subband) for
one block, is poisoned when its write fails or when its sums were built from a
failed time-major read. Stage 1 reads the tiles of blocks *N* - 2 to *N* anew
for every block *N*, as one run of 32 beats per tile and subband, so every
time-major read belongs to one block. When a beat of a run that stage 1 makes
for subband *s* of block *N* returns an error or times out, the slots of block
*N* of every coarse DM in subband *s* (streams ``d * NUM_SUBBANDS + s`` for
``d = 0 ... NUM_COARSE - 1``) are poisoned. This holds also when their writes
succeed and when no delay of a coarse DM reaches the failed tile. The same tile
read for block *N* + 1 or *N* + 2 poisons that block's slots only when that
read fails too. A tile that is not read, because it lies before the history
start, its write failed or it is empty, poisons nothing.

Stage 2 flags every sample whose window reads a poisoned slot until the slot
is rewritten. The window of subband *s* in coarse group *d* for block *N* at
index *I* is the 384 samples ``I - top(s, d)`` to ``I - top(s, d) + 383``.
When one of a group's windows reads a poisoned slot, every sample of the
group's 16 DM trials in the block is flagged with value 0 and carries the
fault bit, as for a failed read of the window. Such samples raise no hit and
update no statistic. A failed candidate write still advances the write index.

Sequencing
----------

Blocks pass the stages in index order. A stage starts a block only when its
input is complete and acknowledged by memory and its output space is free, so
no ring slot is read while it is written. Stage 2 also starts block *N* + 1 only
after clustering has released block *N*, so that the boxcar search knows
whether block *N* was vetoed for a storm before it forms any statistics of
block *N* + 1. With tiers enabled the rule holds for passes: stage 2 starts
each pass only after clustering has released the pass that stage 2 started
before it, and clustering releases every pass once. Stage 1 reads time-major tiles of
blocks *N* - 2 to *N*. Stage 2's window for block *N* reaches back at most 31
blocks, so ``S1_BLOCKS`` must be at least 36. ``TM_TILES`` must be a multiple
of 8 and at least 24, and ``TM_TILES * NUM_CHANNELS`` must be below 2^24. With
24 tile slots the corner turn waits while stage 1 computes, so at least 32 are
needed to sustain the full rate at full size (stage 1 holds three blocks while
the fourth is written). This covers a stream without jumps or restarts. Every
block of fills also takes tile slots and one of the eight descriptors, so with
``SPECTRUM_PERIOD`` 0 a restart at full size needs at least 48 tile slots, and
``RESYNC_LIMIT`` must not exceed the longest jump that Reorder window gives for
the ring, 177 spectra at full size with 32 tile slots.

**History start.** ``H`` is the first index of the block that started the
stream after enable or a restart, and of the block at which a table swap
takes effect when DMC or K1 entries were written since the previous swap.

**Table swap.** Software writes the tables of the inactive bank and sets
``CTRL.SWAP``. ``STATUS.SWAP_BUSY`` is set in the cycle
after that write. The next block that ingest
starts is the switch block. Every stage uses, for each block, the bank that
the block was started with, so a block is processed with one table set from
end to end. ``SWAP_BUSY`` clears, and ``STATUS.ACTIVE_BANK`` changes, when the
boxcar search starts the switch block, or in the following cycle when no block
is in the pipeline. After a swap the inactive bank holds the set that was
active before.

When DMF or K2 entries were written since the previous swap, the switch block
is flushed. The boxcar search flags every DM trial's history at that block, as
at a stream start, but keeps the statistics in use. Clustering queues the
clusters carried into the block at the start of its scan with the carried
flag and does not open them again, as at a stream start, but keeps the short
list. When a second swap is accepted before ingest has started the switch
block of the first, both take effect at that block, and the history start and
the flush apply when either swap calls for them.

Registers
---------

Registers are 32 bits wide at word addresses. A read or write of an address
not listed, and a table access out of range, complete with ``PSLVERR``. Writes
to read-only registers are ignored. An address with ``paddr[1:0]`` not 0
completes with ``PSLVERR``. W1C writes and the ``CTRL`` actions take effect
only with ``PSTRB[0]`` set. Ring and size registers can be written
only while ``STATUS.IDLE`` is 1; otherwise the write completes with
``PSLVERR`` and is ignored. ``PSTRB`` is honoured on RW registers.

The block takes an access in the first cycle of its access phase, with
``pready`` low, and answers from registers in a later cycle, so no path runs
from an APB input to an APB output. A read returns the value that the
register or counter holds in the first cycle of the access phase. A write,
including a W1C clear, a ``CTRL`` action and a ``TBL_DATA`` write, takes
effect at the rising edge that ends its access. ``prdata`` is 0 whenever
``pready`` is low. The cycles below count the setup phase.

.. list-table::
   :header-rows: 1

   * - Access
     - Wait states
     - Cycles
   * - Read of a register, a counter or ``TBL_ADDR``
     - 1
     - 3
   * - Write of a register or ``TBL_ADDR``
     - 1
     - 3
   * - ``TBL_DATA`` write
     - 1
     - 3
   * - ``TBL_DATA`` read
     - 3
     - 5
   * - Access that completes with ``PSLVERR``
     - 1
     - 3

A ``TBL_DATA`` read is decoded in the first cycle of its access phase, where
the table, the bank and the entry are taken into a request register. The
table is read from that register in the second cycle, the entry is returned in
the third, and ``pready`` is high in the fourth. No table write can land
during the read, so it returns the entry as last written. A stage read of the RAM and bank that
the request needs, in the second access cycle or later, delays the read by one
cycle for each cycle it holds the RAM. This does not happen in operation (see
Tables), but software must accept any number of wait states, as APB allows.

A ``TBL_DATA`` write is held in a register for one cycle and is written into
the inactive bank at the rising edge that ends its access. Every later access
sees the new entry, so a ``TBL_DATA`` read whose setup phase follows the write
at once returns the next entry as loaded, and a read of the written entry,
which needs a ``TBL_ADDR`` write first, returns the new value. A stage read of
the entry returns the new value when it is issued in the cycle after the
write's access ends or later.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x43484C31
     - Block identifier
   * - 0x004
     - ``CONFIG``
     - RO
     - parameters
     - 15:0 ``NUM_CHANNELS``, 23:16 ``NUM_COARSE``
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - 0 ``ENABLE``; 1 ``SWAP`` (write 1 to request, reads 0); 2
       ``CLEAR_COUNTERS`` (write 1, reads 0)
   * - 0x00C
     - ``STATUS``
     - RO
     - 0x1
     - 0 ``IDLE``; 1 ``SWAP_BUSY``; 2 ``ACTIVE_BANK``; 3 ``RUNNING`` (from the
       start of the stream until ingest is idle again)
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - 0 ``CAND``; 1 ``FAULT`` (set by every fault event); 2 ``SWAP_DONE``;
       3 ``VETO``
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits; ``irq`` is high while ``IRQ_STATUS & IRQ_ENABLE`` is not 0
   * - 0x018
     - ``FAULTS``
     - W1C
     - 0
     - 0 ``RRESP``, 1 ``BRESP``, 2 ``TIMEOUT``, 3 ``STRAY``, 4 ``TABLE``,
       5 ``QUARANTINE``
   * - 0x01C
     - ``BEAM_ID``
     - RW
     - 0
     - 15:0
   * - 0x020
     - ``RESYNC_LIMIT``
     - RW
     - 1024
     - 15:0, spectra. With ``SPECTRUM_PERIOD`` 0, at most the longest jump
       that Reorder window gives for the ``TM_TILES`` in use, one jump at a
       time
   * - 0x024
     - ``STALE_LIMIT``
     - RW
     - 64
     - 15:0, packets
   * - 0x028
     - ``SPECTRUM_PERIOD``
     - RW
     - 0
     - 23:0, cycles
   * - 0x02C
     - ``NORM_CTRL``
     - RW
     - 0x00FF4006
     - 3:0 ``ALPHA_SHIFT`` (0 to 12, larger values act as 12); 15:8 ``CLIP_SQ`` (Q6.2); 23:16
       ``SAT_LEVEL``
   * - 0x030
     - ``SEED_VAR``
     - RW
     - 25600
     - 23:0, Q16.8
   * - 0x034
     - ``RFI_CTRL``
     - RW
     - 0
     - 7:0 ``KURT_LOW``, 15:8 ``KURT_HIGH`` (Q4.4); 23:16 ``ZERO_DM_SQ``
       (Q6.2)
   * - 0x038, 0x03C
     - ``TM_BASE_LO``, ``TM_BASE_HI``
     - RW
     - 0
     - Byte address bits 31:12 and 39:32; bits 11:0 read 0
   * - 0x040
     - ``TM_TILES``
     - RW
     - 64
     - 15:0. With ``SPECTRUM_PERIOD`` 0, at least 48 at full size for a
       restart to cost no packet (Reorder window)
   * - 0x044, 0x048
     - ``S1_BASE_LO``, ``S1_BASE_HI``
     - RW
     - 0
     - As ``TM_BASE``
   * - 0x04C
     - ``S1_BLOCKS``
     - RW
     - 36
     - 15:0
   * - 0x050, 0x054
     - ``CAND_BASE_LO``, ``CAND_BASE_HI``
     - RW
     - 0
     - As ``TM_BASE``
   * - 0x058
     - ``CAND_RECORDS``
     - RW
     - 16
     - 15:0, at least 2
   * - 0x05C
     - ``CAND_READ_INDEX``
     - RW
     - 0
     - 15:0
   * - 0x060
     - ``CAND_WRITE_INDEX``
     - RO
     - 0
     - 15:0
   * - 0x064
     - ``CAND_SEQUENCE``
     - RO
     - 0
     - Next sequence number
   * - 0x068
     - ``STARVE_LIMIT``
     - RW
     - 64
     - 15:0, cycles
   * - 0x06C
     - ``MEM_TIMEOUT``
     - RW
     - 65535
     - 23:0, cycles, 0 disables
   * - 0x070
     - ``BXS_CTRL``
     - RW
     - 0x00300080
     - 8:0 ``BXS_MIN_COUNT``; 23:16 ``BXS_CLIP`` (Q4.4)
   * - 0x074
     - ``BXS_CTRL2``
     - RW
     - 0x0000801A
     - 7:0 ``OUT_FRAC``; 15:8 ``MASK_FRAC`` (both /256)
   * - 0x078
     - ``CLU_CTRL``
     - RW
     - 0x00101008
     - 7:0 ``DELTA_DM``; 15:8 ``DELTA_T``; 31:16 ``STORM_LIMIT`` (events
       per block)
   * - 0x07C
     - ``IRQ_COAL``
     - RW
     - 0x00000001
     - 7:0 ``IRQ_COUNT``; 31:8 ``IRQ_TIME`` (cycles)
   * - 0x080
     - ``TBL_SEL``
     - RW
     - 0
     - 2:0 table
   * - 0x084
     - ``TBL_ADDR``
     - RW
     - 0
     - 9:0 entry
   * - 0x088
     - ``TBL_DATA``
     - RW
     - undefined
     - 15:0 entry of the inactive bank at ``TBL_ADDR``; every access then
       increments ``TBL_ADDR``
   * - 0x100 + 4 *k*
     - ``COUNT[k]``
     - RO
     - 0
     - Saturating 32-bit event counter *k*

The pipeline reads the control registers as they stand, so a write while the
block runs takes effect as follows. ``SPECTRUM_PERIOD`` and ``IRQ_COAL`` act
at once. ``BEAM_ID`` applies to the packets whose header beat 1 is taken after
the write, ``RESYNC_LIMIT`` also to one taken at the edge that ends the write,
and ``STALE_LIMIT`` to the stale packets whose ``tlast`` is taken at that edge
or later. ``NORM_CTRL``, ``SEED_VAR``, ``RFI_CTRL``, ``BXS_CTRL``,
``BXS_CTRL2`` and ``CLU_CTRL`` act at once in each stage, so their effect on
the blocks in the pipeline is free, and every block that ingest starts after
the write is processed with the new values only.

Tables
------

.. list-table::
   :header-rows: 1

   * - ``TBL_SEL``
     - Table
     - Entries
     - Entry
   * - 0
     - Channel mask
     - ``NUM_CHANNELS``
     - One bit, set to mask the channel. Bits 15:1 read 0
   * - 1
     - K1
     - ``NUM_CHANNELS``
     - 16-bit factor
   * - 2
     - K2
     - ``NUM_SUBBANDS``
     - 16-bit factor
   * - 3
     - DMC
     - ``NUM_COARSE``
     - 16-bit coarse DM
   * - 4
     - DMF
     - ``NUM_DMS``
     - 16-bit fine DM
   * - 5
     - Thresholds
     - 7, by width code
     - ``T_w``, unsigned Q8.8

A ``TBL_DATA`` read or write while ``SWAP_BUSY`` is set completes with
``PSLVERR``, and a write writes nothing, because the stages that have switched
already read the other bank. An access that completes with ``PSLVERR`` does not
increment ``TBL_ADDR``. ``TBL_DATA`` writes the whole entry and ignores
``PSTRB``. After reset bank 0 is active, so you load bank 1 and swap
before the first enable. The default tables for 131.072 µs and DM 0 to 1,000
pc cm^-3 over 1.2 to 1.5 GHz, and reduced-size tables for DM 0 to 128, are
generated by ``sw/gen_tables.py``.

The write timing of an entry is given under Registers. A swap is requested
only by a later ``CTRL`` write, so every accepted table write has landed
before the swap request and goes to the bank that the swap makes active. In the cycle in which the write lands, a stage read of the same
table is served from the active bank as usual. Stages read the inactive bank
only while a swap is pending, when table writes are refused, so a write never
meets a stage read of the same bank's RAM. Should they meet, the stage read
is served and the write is lost.

Stage 2 also reads DMC through a second read port with the same timing, and
takes K1 of channel ``NUM_CHANNELS - 1`` of each bank from a register that
every write of that entry updates together with the table.

Counters
--------

.. list-table::
   :header-rows: 1

   * - *k*
     - Name
     - *k*
     - Name
   * - 0
     - ``CRC_ERROR``
     - 14
     - ``KURTOSIS``
   * - 1
     - ``BEAM_ERROR``
     - 15
     - ``ZERO_DM``
   * - 2
     - ``RANGE_ERROR``
     - 16
     - ``RRESP_ERROR``
   * - 3
     - ``LENGTH_ERROR``
     - 17
     - ``BRESP_ERROR``
   * - 4
     - ``DUPLICATE``
     - 18
     - ``TIMEOUT``
   * - 5
     - ``STALE``
     - 19
     - ``STRAY``
   * - 6
     - ``OVERFLOW``
     - 20
     - ``HITS``
   * - 7
     - ``INCOMPLETE``
     - 21
     - ``ABSORBED``
   * - 8
     - ``MISSING``
     - 22
     - ``VETO``
   * - 9
     - ``RESYNC``
     - 23
     - ``CANDIDATES`` (records released)
   * - 10
     - ``PACKETS`` (admitted)
     - 24
     - ``RING_FULL``
   * - 11
     - ``SATURATED``
     - 25
     - ``TRIGGER_DROP``
   * - 12
     - ``CLIPPED``
     - 26
     - ``BLOCKS`` (blocks searched)
   * - 13
     - ``RESEED``
     - 27
     - ``TABLE_CLAMP``
   * -
     -
     - 28
     - ``SPAN`` (hits absorbed by the veto span)

Requests that meet
------------------

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - Counter read and an increment in the first cycle of its access phase
     - The read returns the value before the increment, and the increment is
       kept.
   * - ``CLEAR_COUNTERS`` and an increment in the cycle in which the write
       completes
     - The clear wins and that increment is lost. An increment earlier in the
       access is cleared too.
   * - ``CAND_READ_INDEX`` write and a record's ring-full check in the cycle in
       which the write completes
     - The check uses the old read index, so a record may be dropped that the
       new index would have admitted.
   * - ``CTRL.SWAP`` while ``SWAP_BUSY``
     - Ignored.
   * - ``TBL_DATA`` write while ``SWAP_BUSY``
     - ``PSLVERR``, nothing written.
   * - W1C write to ``IRQ_STATUS`` or ``FAULTS`` and a new event on the same
       bit in the cycle in which the write completes
     - The bit stays set. An event earlier in the access is cleared.
   * - ``TBL_DATA`` write followed at once by a ``CTRL.SWAP`` write
     - The entry is written before the swap is requested, so it is in the bank
       that becomes active.
   * - ``CTRL.ENABLE`` cleared and set again before ``STATUS.IDLE``
     - The pipeline stays disabled from the clearing write until ingest, the
       memory port and the sequencer are idle, as for ``STATUS.IDLE``, which
       itself reads 0 while ``CTRL.ENABLE`` is 1. Packets in between are
       discarded without being counted. The new start then acts as the rise of
       ``CTRL.ENABLE`` for ingest and the normalizer.
   * - Two clients on one ring slot
     - Never happens with the ring sizes above. Rings that overlap in memory
       give undefined results.

Observation points
------------------

Two internal streams are part of this specification, so that a testbench can
check dedispersed series and hits bit-exactly. ``chl_top`` instantiates the
interface ``dd`` (``chl_dd_if``) between stage 2 and the boxcar search, and
``hit`` (``chl_hit_if``) between the search and clustering. A transfer takes
place in a cycle in which ``valid`` and ``ready`` are both high.

.. list-table::
   :header-rows: 1

   * - Stream
     - Transfer
   * - ``dd``
     - One dedispersed sample: ``dm`` (*D*), ``time_offset`` (*t*), ``value``,
       ``flag``, ``block_index`` (*I*), ``bank``, ``fault`` and ``flush``.
       ``flush`` is set on every sample of a flushed switch block (see
       Sequencing). ``fault`` is set
       when the block's descriptor carries a memory fault, or when a read of
       the DM trial's coarse-group window returned an error or timed out. The samples
       of a block arrive for *D* = 0 to ``NUM_DMS - 1`` and, within each, for
       *t* = 0 to 255. ``dm_first`` and ``dm_last`` mark *t* = 0 and 255,
       and ``block_last`` marks the block's last sample.
   * - ``hit``
     - ``kind`` HIT: a hit with ``dm``, ``time_offset`` (its time is
       ``block_index + time_offset``), ``width_code`` (log2 of the width) and
       ``snr``. ``kind`` DM_END follows the hits of each DM trial and carries its
       trial, and ``kind`` BLOCK_END follows the last DM_END of a block and
       carries ``NUM_DMS - 1``. In both markers ``time_offset``,
       ``width_code`` and ``snr`` are 0. Every record carries the
       ``block_index`` and ``flush`` of its block, and ``fault`` is its sample's fault bit
       (for a marker, that of the trial's last sample).

Downsampling tiers
------------------

Above the DM whose sweep fills the base limits, the base trials cannot follow
a pulse, and its smearing within one channel is already wider than a sample.
Three tiers extend the search at lower time resolution. Tier *k* (1, 2 or 3)
has the factor ``D = 2^k`` and works on tier samples, each the sum of *D*
consecutive base spectra. Its delay limits are those of the base counted in
tier samples, so tier *k* reaches a sweep *D* times as long. Each tier has
``NUM_COARSE / 2`` coarse DMs and ``NUM_TIER_DMS = 8 * NUM_COARSE`` DM
trials, 16 fine DMs per coarse DM as in the base. Every rule of the base
sections holds for a tier unless this section states otherwise.

Tiers are enabled one by one in ``TIER_CTRL``. With every tier disabled the
block behaves exactly as described in the sections above.

The block as built has the tiers in its top level, and ``CONFIG.TIERS`` reads
1. The tier unit writes the tier rings, and the sequencer, stage 1, stage 2,
the boxcar search, clustering and the output run the tier passes.

Tier samples
~~~~~~~~~~~~

Tier sample *j* of channel *c* covers the base spectra ``D j`` to
``D j + D - 1``. It is::

  TMk(c, j) = sat127((sum over i = D j ... D j + D - 1 of TM(c, i) + 2^(r - 1)) >>> r)

with the shift ``r`` = 1, 1 and 2 for tiers 1, 2 and 3. TM is the sample as
the corner turn reads it out, with its tile and spectrum masks applied, so a
masked base sample adds 0. ``>>>`` is an arithmetic shift and ``sat127``
limits to -127 ... 127, as in the normalizer. With the normalizer's 16 units
per standard deviation the noise of a tier sample is 11.3, 16 and 11.3 units
for tiers 1, 2 and 3. A partly masked tier sample is not rescaled.

A tier spectrum is masked when all *D* of its base spectra are masked
spectra (fills or zero-DM spectra). Tier indices count from 0 at base index 0,
so base index *i* lies in tier sample ``i / D``. A block at index *I* holds the
``L = 256 / D`` tier samples ``J = I / D`` to ``J + L - 1`` of each tier
(128, 64 and 32). Because blocks start at multiples of 256 and every block is
completed at a restart or disable, a tier sample never spans two blocks.

The tier samples are formed from the corner turn's readout, not read back from
the time-major ring, so a failed base write does not change them.

Tier time-major rings
~~~~~~~~~~~~~~~~~~~~~

Each tier has a time-major ring with the base layout. A tier tile holds 32
tier samples of every channel and spans *D* base tiles. Tier tile slots are
used in turn, from slot 0 after reset, one per tier tile, and wrap after
``TIERk_TM_TILES`` slots. A disabled tier writes nothing and takes no slot.
The line of channel *c* in tier tile slot *p* is the 32 bytes at
``TIERk_TM_BASE + 32 (p * NUM_CHANNELS + c)``, and its byte *s* is tier sample
*s* of the tier tile.

Base tile *t* of a block fills part ``t mod D`` of its tier tile, that is
bytes ``(t mod D) * 32 / D`` to ``(t mod D + 1) * 32 / D - 1`` of each line
(16, 8 or 4 bytes). The part is written with a partial beat in which
``WSTRB`` is set for those bytes, and for the bytes of the parts before it in
the same tier tile that are not yet written. With tiers enabled, the rule of
the memory port that ``WSTRB`` is all ones holds for every other write.

The part of an empty base tile holds only zeros and is not written on its
own. Its zero bytes go out with the write of the next part of the tier tile
that holds data, whose strobe then starts at the first unwritten part. When
the last part of a tier tile is empty and an earlier part held data, the
last part writes zeros over every part after the last one with data, in one
write of ``NUM_CHANNELS`` beats. A tier tile with no part that holds data is
empty. It takes its slot but is not written, and stage 1 reads it as zeros
without reading the ring and without a fault. Every byte of a tier tile that
is written is written once, in a write whose strobe covers a run of whole
parts that ends at the part being written. The beats
of 8 consecutive channels, starting at a multiple of 8, form one burst of
8 beats per tier, so every tier write burst is 256 bytes at a 256-byte
aligned address.

The tier writes sit between the corner turn and stage 1 in the write order,
tier 1 first, because the corner turn's readout waits for room in the tier
queues. The full order is output, corner turn, tier 1, tier 2, tier 3,
stage 1.

The corner turn reads out a tile only when its base slot and every tier slot
that the tile writes are no longer needed by stage 1. Slots are released when
stage 1 has finished every pass of a block (see Tier passes). At the end of
block *N* the base slots of block *N* - 2 and the tier slots of tier *k* in
block ``N - 2D`` are released together, because the next tier pass still reads
the 16 tier tiles before its block. A tile that starts a tier tile (base tile
*t* with ``t mod D = 0``) needs a free slot of that tier, and the other parts
write the slot that the first part took. ``TIERk_TM_TILES`` must be at least::

  16 + (8 / D) (TM_TILES / 8 - 2)

which gives 40, 28 and 22 tier tiles with the reset value of ``TM_TILES``
(8 blocks). A tier pass of stage 1 reads the 16 tier tiles before its block
and the ``8 / D`` tier tiles of the block, and the base ring lets the corner
turn write at most ``TM_TILES / 8 - 3`` blocks beyond that block, so with this
size the corner turn never waits for a tier slot. A smaller value is not
allowed. ``TIERk_TM_TILES * NUM_CHANNELS`` must be below 2^24.

With every tier enabled the memory engine serves six more rings.

.. list-table::
   :header-rows: 1

   * - Ring of tier *k*
     - Streams
     - Stream size
     - Writer
     - Reader
   * - Tier time-major
     - 1, at ``TIERk_TM_BASE``
     - ``TIERk_TM_TILES * NUM_CHANNELS`` beats
     - Corner turn, in partial beats
     - Stage 1
   * - Tier stage-1 sums
     - ``NUM_COARSE / 2 * NUM_SUBBANDS``, stream *q* at
       ``TIERk_S1_BASE + 512 q TIERk_S1_BLOCKS``
     - ``16 TIERk_S1_BLOCKS`` beats
     - Stage 1
     - Stage 2

Tier tables
~~~~~~~~~~~

Each tier has its own DMC (``NUM_COARSE / 2`` entries), DMF
(``NUM_TIER_DMS`` entries) and threshold table (7 entries) in each of the
banks 0 and 1, and uses the base channel mask, K1 and K2. The delays of
tier *k* follow the formulas of Delay tables with the tier's DMC and DMF, in
tier samples, for channel *c* in subband *s*, coarse DM ``d = T / 16`` and
tier trial *T*::

  delta1k(c, d) = min(511, (DMCk[d] * K1[c] + 2^15) >> 16)
  uk(s, T)      = min(7936, (DMFk[T] * K2[s] + 2^15) >> 16)
  topk(s, d)    = uk(s, 16 d + 15)
  delta2k(s, T) = min(topk(s, d), max(topk(s, d) - 128, uk(s, T)))

Because the delays count tier samples, a tier table entry holds the DM
divided by *D* in the units of the base tables. Clamps set the fault
``TABLE`` and count in the tier's own ``TABLE_CLAMP`` counter, once per stage
and pass.

The default tables give tier *k* the DMs from ``M 2^(k - 1)`` to ``M 2^k``,
where *M* is the top DM of the base tables (1,000 pc cm^-3 at full size and
128 at the reduced size), at 131.072 µs over 1.2 to 1.5 GHz. At full size the
tiers therefore reach DM 2,000, 4,000 and 8,000. In tier samples each tier
covers the upper half of the base sweep with half the trials of the base, so
its trial spacing and group spread are those of the base. The tables are generated by ``sw/gen_tables.py``,
which checks that every channel keeps ``delta1 <= 511``,
``delta1 + delta2 <= 8,191`` and a group spread of at most 128 tier samples.

DM trials of a tier are numbered after the base trials. The global number of
trial *i* of tier *k* is::

  NUM_DMS + NUM_TIER_DMS (k - 1) + i = 16 NUM_COARSE + 8 NUM_COARSE (k - 1) + i

that is ``1,024 + 512 (k - 1) + i`` at full size and ``128 + 64 (k - 1) + i``
at the reduced size. Records, hits and ``DELTA_DM`` use the global number.

Tier passes
~~~~~~~~~~~

Every block is processed in up to four passes: the base pass, then one pass
of each tier enabled for the block, in the order tier 1, 2, 3. Stage 1,
stage 2, the boxcar search, clustering and the output take the passes in
that order, each with its tier, the 64-bit first index *I* of the block, the
block's table bank and the block's flags. Every pass uses the bank that its
block was started with. Stage 1 starts the passes of a block only when every
base and tier write of the block's tiles is acknowledged.

The tiers enabled for a block are those of ``TIER_CTRL.ENABLE`` when ingest
starts the block, and ``TIER_CTRL.ACTIVE`` shows them for the latest block
started. A change therefore takes effect at the next block start and never
splits a block.

**History start.** Tier *k* has its own history start ``Hk`` in tier
samples. It is ``I / D`` of the block at which the tier starts its stream: the
block that starts the base stream after enable or a restart, and the first
block for which the tier is enabled after a block in which it was not. It is
also set at a switch block when K1 or tier *k*'s DMC entries were written
since the previous swap. ``TMk(c, j)`` reads as 0 for ``j < Hk``. A swap of
tier tables alone does not move the base history start.

Tier stage 1
~~~~~~~~~~~~

For the pass of tier *k* of the block at index *I*, with ``J = I / D``,
coarse DM ``d = 0 ... NUM_COARSE / 2 - 1``, subband *s* and
``t = 0 ... L - 1``::

  S1k[d][s](J + t) = sum over the 32 channels c of s of TMk(c, J + t - delta1k(c, d))

The sum is exact in 16-bit two's complement. The pass reads the
``512 + L`` tier samples ``J - 512`` to ``J + L - 1`` of each channel, which
are the 16 tier tiles before the block and the ``8 / D`` tier tiles of the
block.

Each tier has a stage-1 ring of ``NUM_COARSE / 2 * NUM_SUBBANDS`` streams,
stream ``q = d * NUM_SUBBANDS + s`` at ``TIERk_S1_BASE + 512 q TIERk_S1_BLOCKS``,
each a ring of ``256 TIERk_S1_BLOCKS`` sums in slots of 256 sums (16 beats).
A tier's write position is 0 after reset and advances by *L* after every pass
of the tier. The pass writes the sum of tier time ``J + t`` at position
``P + t`` of every stream, with *P* the position at the start of the pass,
into beat ``(P + t) / 16``, bits ``16 j + 15 : 16 j`` with
``j = (P + t) mod 16``. A pass writes ``16 / D`` beats per stream (8, 4 or 2),
so *D* passes fill one slot. ``TIERk_S1_BLOCKS`` must be at least 36.

Tier stage 2
~~~~~~~~~~~~

For the same pass, tier trial ``T = 0 ... NUM_TIER_DMS - 1`` and
``t = -64 ... L - 1``::

  DDk[T](J + t) = sum over subbands s of S1k[T / 16][s](J + t - delta2k(s, T))

The sum is exact in 18-bit two's complement. Each trial of a pass has
``64 + L`` samples (192, 128 and 96). The first 64, the lead-in, are the 64
tier times before the block. They were also outputs of the tier's previous
pass, and are computed again from the stage-1 ring with the bank of the
current block. They take the place of the
boxcar history of the base. A stage-1 sum of tier time *x* is read at position
``P + x - J`` of its stream, modulo the ring.

A tier sample is flagged, and its value is 0, by the rules of Stage 2 with
``J + t`` for ``I + t``, ``Hk`` for *H*, ``delta2k`` for ``delta2`` and tier
spectra for spectra:

* ``J + t - max_s delta2k(s, T) - 511 < Hk``;
* a read of its coarse group's window for the pass returned an error or timed
  out, or the window reads a poisoned tier stage-1 slot;
* ``256 M > MASK_FRAC (S + 1)``, with ``S = max_s delta2k(s, T)`` and *M* the
  number of masked tier spectra among ``J + t - S`` to ``J + t``. Tier
  spectra before ``Hk`` count as not masked.

The window of subband *s* in coarse group *d* for the pass is the
``192 + L`` sums from tier time ``J - 64 - topk(s, d)`` to
``J + L + 127 - topk(s, d)`` (320, 256 and 224 sums). It reaches back at most
8,000 tier samples, which 36 slots hold with the same lead of stage 1 over
stage 2 as the base ring. Stage 2 reads exactly the beats that hold it:
``12 + L / 16`` beats when its first tier time is a multiple of 16, and one
more otherwise. Only the sums of the window up to tier time
``J + L - 1`` count when the window is checked for a poisoned slot. The rest
lies ahead of the tier's write position, is never used by a sample, and its
slot can still carry the poison of a write 36 or more slots earlier.

Every sample of tier trial *T*, flagged or not, carries the sweep of the trial
in tier samples, formed with tier *k*'s tables of the block's bank::

  sweep(T) = delta1k(NUM_CHANNELS - 1, T / 16) + delta2k(NUM_SUBBANDS - 1, T)

Tier boxcar search
~~~~~~~~~~~~~~~~~~

A tier trial's samples arrive in time order, lead-in first. Lead-in samples
enter the boxcar history with their flags, raise no hit and are not
accumulated into the statistics. The boxcars, thresholds, hit selection and
S/N follow Boxcar search, with the tier's threshold table and widths of 1 to
64 tier samples. The base rule that the last 63 samples of the previous block
continue the series does not apply to tier trials, because the lead-in
supplies them.

The statistics of a tier trial are taken over a super-block of 256 tier
samples, tier times ``256 m`` to ``256 m + 255``, which are the *D* blocks
with ``I / (256 D) = m``. Samples of the passes of super-block *m* are
accumulated as in Boxcar search, and at the end of its last pass the next
statistics are formed. They are in use for every pass of super-block
``m + 1``. The clip is off for a super-block when the statistics in use are
not valid or when the previous super-block had
``256 n_out > OUT_FRAC (n + n_out)``.

When the tier starts its stream (see History start), the statistics in use of
every tier trial are not valid for the rest of that super-block, and the
samples of the remaining passes of the super-block form its next statistics.
An accumulation that a stream start interrupts is discarded.

The dedispersed samples carry no restart mark, so the boxcar search takes a
tier pass as the start of its tier's stream when the base pass of the same
block started the base stream (see Boxcar search) or when the tier had no pass
in the block before. This is the rule of History start as the samples show
it. As in the base, a restart whose first block follows on from the block
before it is not seen.

The rule of After a storm veto applies to each tier's super-blocks. A tier's
span holds ``E``, the last tier sample of the vetoed block (``I / D + L - 1``).
The next mean formed at the end of super-block *m* is ``mu_b`` as it is when
the span is known at the start of the super-block's last pass and
``256 m - S(d) <= E``, with ``S(d)`` the trial's sweep in tier samples. A veto
of an earlier pass of the super-block, or of the base pass of its last block,
is known by then, so it lifts the hold for every trial of the tier. Only a
veto of the last pass itself comes too late, as a veto does in the base. A
block that starts the base stream clears every tier's span. A tier's own
stream start clears its span, unless the veto is of the base pass of the
same block.

A flushed switch block flags no tier sample, because the lead-in is computed
with the new bank. Each hit is counted in the tier's ``HITS`` counter.

Tier clustering
~~~~~~~~~~~~~~~

Clustering follows Clustering for each pass on its own, with times in tier
samples, trials by global number and the pass's block spanning tier times
*J* to ``J + L - 1``. A closing cluster is carried when its peak time is at
least *J* and ``time_high + DELTA_T >= J + L``. In a tier pass the run span
of the storm measure is ``224 / D`` tier samples (112, 56 and 28), 7/8 of the
pass as in the base, and ``STORM_LIMIT`` applies to each pass. Clusters never
merge across passes, so a pulse near the DM at which one tier hands over to
the next can give a record in both.

The carried clusters and the short list of a pass form the context of its
tier. It is saved at the end of the pass and restored at the start of the
tier's pass of the next block that ingest starts, with every carried cluster
in the slot it had. The base keeps its own context in the same way while the
tier passes run. A tier context has a valid bit and the sequence number of the
block that resumes it. The valid bit is cleared at reset, when
``CTRL.ENABLE`` rises and when the tier is enabled, and is set when a pass
saves the context. A context that is not valid, or that is stamped for another
block, is dropped at the start of the pass. Its clusters release no record
and the pass starts with no carried cluster and an empty short list.

When the block starts the base stream, a valid context is restored as the
base restores its own: its carried clusters are queued at the start of the
pass with the carried flag and are not opened again, and the short list is
empty. A restart therefore releases the clusters carried into it, in every
tier as in the base. The clusters that a tier carries out of its last pass
before the tier is disabled, or before ``CTRL.ENABLE`` is cleared, are
dropped.

At a switch block that is flushed for tier *k* (K2 or tier *k*'s DMF entries
were written since the previous swap), the tier's carried clusters are queued
at the start of the pass with the carried flag and are not opened again, and
its short list is kept, as for the base.

Each pass that is vetoed gives one veto record of its tier, and the other
passes of the block are not affected. The tier counts vetoes, released
records, absorbed hits and passes in its own counters.

Each tier keeps a veto span of its own, in tier samples, with the rules of
Veto span and Boxcar search applied to its passes and its statistics periods.
A storm veto of a tier pass sets that tier's span. A storm veto of the base
pass sets the span of every enabled tier as well, with ``E`` at the last tier
sample of the block, and the tier's passes of the vetoed block and of the
next block are its absorbing passes.
The sweep bound ``SPAN_SWEEP`` is taken in tier samples. Span hits of every
pass count in ``SPAN``.

Tier records
~~~~~~~~~~~~

A block's records are released pass by pass in pass order, each pass's
records in the order they closed. Records of tier passes use the format of
Candidate and trigger records with these differences.

.. list-table::
   :header-rows: 1

   * - Field
     - Tier record
   * - Peak index (bytes 0 to 7)
     - ``D j + D - 1``, the last base spectrum of the peak tier sample *j*.
       For a veto, the block's first index *I*.
   * - DM trial, lowest and highest DM trial
     - Global numbers
   * - Width (byte 10)
     - Width of the peak hit in tier samples (1 to 64), ``D`` times as many
       base spectra
   * - Flags (byte 11)
     - Bits 0 to 4 as in the base, bits 6:5 the tier (0 for the base, 1 to 3)
   * - Earliest and latest hit time (bytes 20 to 23)
     - In base spectra, *D* times the offset in tier samples, saturating
   * - Hit count of a veto
     - The pass's hit count, absorbed hits included

Bits 6:5 of byte 11 were reserved and are 0 in base records. The trigger
record carries the flags byte in bits 31:24 of beat 1, so its bits 30:29 give
the tier.
Every record takes the next sequence number, whatever its tier.

Tier memory errors
~~~~~~~~~~~~~~~~~~

A tier write burst that fails poisons its tier tile. The poison is kept per
tier tile: a failed write of any part sets it, and it is cleared when the
block of the tier tile that next takes the slot is claimed, before any write
of that tier tile. An empty tier tile carries no poison. Stage 1 reads every channel of a poisoned
tier tile as 0 in every pass whose window reaches the tile. Only the pass of
the block that holds the tile carries the memory fault, as the base does for
a failed base tile. The memory
fault flag of a tier pass is set by a failed write of the block's base tiles,
of the block's own tier tiles of that tier, or by a memory error of the pass's
own stage-1 reads and writes. A stage-1 error of another pass of the block does
not set it.

A tier stage-1 slot is written by *D* passes. A failed write of any of them
poisons the slot of that stream, and only the write of the pass that next
starts the slot (position a multiple of 256) clears it. Stage 2 then flags
every sample of the group's 16 trials in each pass whose window reads the
slot, as for the base. Read errors on tier rings follow the base rules.

Tier latency
~~~~~~~~~~~~

Every candidate and trigger record, of every tier, is out within 1,280
spectra of the spectrum that carries the pulse's lowest-frequency end. Each
stage finishes all passes of a block within one block time at 32.768 µs, so
the base pass of the next block starts as it would without tiers and the
latency of base records does not change.

Tier registers
~~~~~~~~~~~~~~

The tier registers lie in the free space of the register map. Ring and size
registers follow the rules of the base ones, so they can be written only while
``STATUS.IDLE`` is 1. Tier *k* has its ring registers at
``0x090 + 0x18 (k - 1)``.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x004
     - ``CONFIG``
     - RO
     - parameters
     - As in Registers, and bit 24 ``TIERS``, 1 when the tiers are built in
   * - 0x080
     - ``TBL_SEL``
     - RW
     - 0
     - 2:0 table; 5:4 ``TIER``, 0 for the base tables, *k* for tier *k*
   * - 0x08C
     - ``TIER_CTRL``
     - RW
     - 0
     - 2:0 ``ENABLE``, bit *k* - 1 for tier *k*; 10:8 ``ACTIVE`` (RO), the
       tiers of the latest block that ingest started
   * - 0x090, 0x094
     - ``TIER1_TM_BASE_LO``, ``TIER1_TM_BASE_HI``
     - RW
     - 0
     - As ``TM_BASE``
   * - 0x098
     - ``TIER1_TM_TILES``
     - RW
     - 40
     - 15:0
   * - 0x09C, 0x0A0
     - ``TIER1_S1_BASE_LO``, ``TIER1_S1_BASE_HI``
     - RW
     - 0
     - As ``TM_BASE``
   * - 0x0A4
     - ``TIER1_S1_BLOCKS``
     - RW
     - 36
     - 15:0, slots of 256 tier sums
   * - 0x0A8 to 0x0BC
     - ``TIER2_...``
     - RW
     - as tier 1, ``TIER2_TM_TILES`` 28
     - As tier 1
   * - 0x0C0 to 0x0D4
     - ``TIER3_...``
     - RW
     - as tier 1, ``TIER3_TM_TILES`` 22
     - As tier 1

With ``TBL_SEL.TIER`` not 0, tables 3 (DMC, ``NUM_COARSE / 2`` entries),
4 (DMF, ``NUM_TIER_DMS`` entries) and 5 (thresholds, 7 entries) select the
tier's own table, and a ``TBL_DATA`` access to any other table completes with
``PSLVERR``, as for an entry out of range. Tier tables are written into the
inactive bank and swap with the base tables at one ``CTRL.SWAP``.

While ``CONFIG.TIERS`` reads 0, the tier registers, tables and counters read
and write as specified, with the same access timing and ``PSLVERR`` rules,
but have no effect: no tier is enabled for any block whatever
``TIER_CTRL.ENABLE`` holds, ``TIER_CTRL.ACTIVE`` reads 0 and the tier counters
stay 0.

With tiers enabled, the base counters ``HITS``, ``ABSORBED``, ``VETO``,
``CANDIDATES``, ``BLOCKS`` and ``TABLE_CLAMP`` count the base pass only. Each
tier has its own six, ``COUNT[29 + 6 (k - 1) + n]`` at
``0x174 + 0x18 (k - 1) + 4 n``. Every other counter counts the events of all
passes.

.. list-table::
   :header-rows: 1

   * - *n*
     - Tier counter
   * - 0
     - ``HITS``
   * - 1
     - ``ABSORBED``
   * - 2
     - ``VETO``
   * - 3
     - ``CANDIDATES`` (records released)
   * - 4
     - ``BLOCKS`` (passes searched)
   * - 5
     - ``TABLE_CLAMP``

Tier observation points
~~~~~~~~~~~~~~~~~~~~~~~

The ``dd`` and ``hit`` streams carry every pass, with a ``tier`` field, and
``dm`` holds the trial within the pass (0 to ``NUM_TIER_DMS - 1`` in a tier
pass), so the global trial number is ``dm`` for the base and
``NUM_DMS + NUM_TIER_DMS (tier - 1) + dm`` for a tier. The global number is
formed only where a record is written, which keeps every trial field of the
streams at the width of the base trials. In a tier pass ``time_offset`` counts
from the first lead-in sample, so a sample's tier time is
``block_index / D - 64 + time_offset``. ``dm_first`` marks offset 0 and
``dm_last`` offset ``63 + L``. Hits have offsets of 64 and more. The markers
DM_END and BLOCK_END are sent for each pass, and BLOCK_END carries the
pass's last trial.

Tier requests that meet
~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests
     - Outcome
   * - ``TIER_CTRL`` write and a block start by ingest in one cycle
     - The block takes the enables from before the write.
   * - ``TIER_CTRL.ENABLE`` bit cleared and set again between two block
       starts
     - The tier stays enabled. Its stream does not start again and its
       context stays valid.
   * - A tier's first write of a tier tile and a failed write of the
       previous tier tile in the same slot
     - Never happens: the previous tile's parts are acknowledged before the
       block that holds them is read by stage 1, and the slot is reused only
       after that.
