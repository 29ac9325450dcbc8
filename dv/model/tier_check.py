#!/usr/bin/env python3
"""Tier vectors for the tier self-test of the reference model."""

import argparse
import sys
from pathlib import Path

import numpy as np

SUBBAND_CHANNELS = 32
FINE_PER_COARSE = 16
BLOCK = 256
TILE = 32
TILES_PER_BLOCK = BLOCK // TILE
LEAD = 64
S1_REACH = 512
S1_SLOT = 256
DELAY1_MAX = 511
DELAY2_MAX = 7936
SPREAD_MAX = 128
TIERS = (1, 2, 3)
TBL_K1, TBL_K2, TBL_DMC, TBL_DMF, TBL_THRESH = 1, 2, 3, 4, 5
MASK32 = 0xFFFFFFFF

# Stimulus settings, shared with the self-test through the stimulus file
FIRST_INDEX = 81920
TM_TILES = 24
S1_BLOCKS = 36
MASK_FRAC = 128
TM_BASE = {1: 0x10_0000_0000, 2: 0x20_0000_0000, 3: 0x30_0000_0000}
S1_BASE = {1: 0x40_0000_0000, 2: 0x50_0000_0000, 3: 0x60_0000_0000}
# Beats are written out for these blocks only, to keep the files small
BEAT_BLOCKS = set(range(0, 8)) | set(range(16, 22)) | set(range(36, 40))


def tier_tiles(tier):
    """The smallest TIERk_TM_TILES the specification allows with TM_TILES = 24."""
    return 16 + (8 >> tier) * (TM_TILES // 8 - 2)


def tier_writes(data_parts, factor):
    """Part runs (low, high) that one tier tile writes, given the parts that hold data.

    A run ends at each data part and starts after the data part before it. An empty last part after
    a data part closes the tile with a run of zeros. A tile without data writes nothing.
    """
    runs = []
    low = 0
    for part in sorted(data_parts):
        runs.append((low, part))
        low = part + 1
    if data_parts and low < factor:
        runs.append((low, factor - 1))
    return runs


def run_kind(low, high, data_parts):
    """Name the empty parts that a run covers, for the coverage summary."""
    if high not in data_parts:
        return "trailing"
    if low == high:
        return "plain"
    return "leading" if low == 0 else "gap"


def mix(value):
    value &= MASK32
    value ^= value >> 15
    value = (value * 0x2C1B3C6D) & MASK32
    value ^= value >> 12
    value = (value * 0x297A2D39) & MASK32
    value ^= value >> 15
    return value


def base_samples(index, num_channels, seed):
    """Readout before masks, samples of 256 spectra from index: the hash that the self-test repeats."""
    spectra = (np.arange(BLOCK, dtype=np.uint64) + np.uint64(index)) & np.uint64(MASK32)
    channels = np.arange(num_channels, dtype=np.uint64)
    h = (spectra[None, :] * np.uint64(0x9E3779B1) + channels[:, None] * np.uint64(0x85EBCA77)
         + np.uint64(seed) * np.uint64(0xC2B2AE3D)) & np.uint64(MASK32)
    h ^= h >> np.uint64(15)
    h = (h * np.uint64(0x2C1B3C6D)) & np.uint64(MASK32)
    h ^= h >> np.uint64(12)
    h = (h * np.uint64(0x297A2D39)) & np.uint64(MASK32)
    h ^= h >> np.uint64(15)
    values = (h % np.uint64(97)).astype(np.int64) - 48
    # Runs of large samples, so that tier samples saturate
    burst = ((spectra[None, :] >> np.uint64(3)) + channels[:, None]) % np.uint64(53) == 0
    sign = np.where((h >> np.uint64(7)) & np.uint64(1), 1, -1)
    values = np.where(burst, 120 * sign, values)
    return values


def channel_masked(tile_index, channel, seed):
    return mix(tile_index * 0x632BE5AB + channel * 0x1B873593 + seed) % 29 == 0


def read_tables(path):
    tables = {}
    for line in Path(path).read_text().splitlines():
        if not line.strip() or line.startswith("#"):
            continue
        select, entry, value = line.split()
        select = int(select)
        tables.setdefault(select, {})[int(entry)] = int(value, 16)
    return tables


def as_list(entries):
    return [entries[k] for k in range(len(entries))]


class Bank:
    """Base K1 and K2 and one tier's tables, with the tier delays of the specification."""

    def __init__(self, k1, k2, dmc, dmf, thresh):
        self.k1 = np.array(k1, dtype=np.int64)
        self.k2 = np.array(k2, dtype=np.int64)
        self.dmc = np.array(dmc, dtype=np.int64)
        self.dmf = np.array(dmf, dtype=np.int64)
        self.thresh = list(thresh)

    def delta1(self):
        """delta1k(c, d) as an array [d, c]."""
        raw = (self.dmc[:, None] * self.k1[None, :] + (1 << 15)) >> 16
        return np.minimum(DELAY1_MAX, raw)

    def delta2(self):
        """delta2k(s, T) as an array [T, s], with topk(s, d) = uk(s, 16 d + 15)."""
        u = np.minimum(DELAY2_MAX, (self.dmf[:, None] * self.k2[None, :] + (1 << 15)) >> 16)
        trials = len(self.dmf)
        top = u[np.arange(trials) // FINE_PER_COARSE * FINE_PER_COARSE + FINE_PER_COARSE - 1]
        return np.minimum(top, np.maximum(top - SPREAD_MAX, u)), top


def wrap(values, bits):
    values = np.asarray(values, dtype=np.int64)
    modulus = 1 << bits
    values = values % modulus
    return np.where(values >= modulus // 2, values - modulus, values)


def sat127(values):
    return np.clip(values, -127, 127)


def schedule(num_blocks):
    """Per block: index, base stream start, bank, tier enables, tier history moves and flushes, events."""
    blocks = []
    index = FIRST_INDEX
    bank = 0
    for n in range(num_blocks):
        b = {"number": n, "stream_start": n == 0, "fails": [], "masks": []}
        if n == 62:
            # Restart five blocks ahead, in the middle of every tier's super-block
            index += 5 * BLOCK
            b["stream_start"] = True
        b["index"] = index
        b["enable"] = {1: not 56 <= n <= 57, 2: 3 <= n <= 40, 3: True}
        b["history"] = {1: False, 2: False, 3: False}
        b["flush"] = {1: False, 2: False, 3: False}
        if n == 20:
            # Swap to bank 1: tier 1 DMC and tier 2 DMF were written
            bank = 1
            b["history"][1] = True
            b["flush"][2] = True
        if n == 50:
            # Swap back to bank 0 with K1 written, which moves every tier's history start
            bank = 0
            b["history"] = {1: True, 2: True, 3: True}
        b["bank"] = bank
        if n == 36:
            b["masks"].append((7, 181))
        if n == 37:
            b["masks"].append((0, 256))
        if n == 38:
            b["masks"].append((0, 99))
            b["masks"].append((131, 3))
        if n == 39:
            # Base tiles 1, 5, 6 and 7 empty: inner gaps and trailing zeros in tiers 2 and 3
            b["masks"].append((32, 32))
            b["masks"].append((160, 96))
        if n == 32:
            # Block 37 takes the slot of this tier tile with an empty one
            b["fails"].append(("tm", 1, 0))
        if n == 36:
            # The trailing zero write of tier 1's first tier tile
            b["fails"].append(("tm", 1, 1))
        if n == 38:
            # A write whose strobe covers the three empty parts before it
            b["fails"].append(("tm", 2, 3))
        if n == 39:
            b["fails"].append(("tm", 3, 7))
        if n == 24:
            b["fails"].append(("tm", 2, 5))
        if n == 42:
            b["fails"].append(("tm", 3, 0))
        if n == 40:
            b["fails"].append(("s1", 1, 3))
        if n == 3:
            # Poisons slot 1 of stream 5 until the ring comes round to it at block 76
            b["fails"].append(("s1", 1, 5))
        if n == 33:
            b["fails"].append(("group", 3, 1))
        if n == 45:
            b["fails"].append(("read", 1, 40))
        blocks.append(b)
        index += BLOCK
    return blocks


class Tier:
    """The state of one tier between passes, kept by tier time and by ring position."""

    def __init__(self, tier, num_channels, num_coarse):
        self.tier = tier
        self.factor = 1 << tier
        self.shift = 2 if tier == 3 else 1
        self.length = BLOCK // self.factor
        self.num_channels = num_channels
        self.subbands = num_channels // SUBBAND_CHANNELS
        self.groups = num_coarse // 2
        self.trials = self.groups * FINE_PER_COARSE
        self.tiles = tier_tiles(tier)
        self.ring = S1_BLOCKS * S1_SLOT
        self.samples = {}  # tier time -> tier samples of every channel
        self.tile_number = {}  # tier time / 32 -> tier tile number
        self.poisoned_tiles = set()
        self.empty_tiles = set()  # tier time / 32 of tier tiles with no data part
        self.kinds = {"plain": 0, "leading": 0, "gap": 0, "trailing": 0}
        self.tiles_made = 0
        self.empty_made = 0
        span = (FIRST_INDEX + (1 << 16) * BLOCK) >> tier
        self.s1 = np.zeros((self.groups * self.subbands, span), dtype=np.int64)  # stream, tier time
        self.formed = np.zeros((self.groups * self.subbands, span), dtype=bool)
        self.masked_at = np.zeros(span, dtype=bool)
        self.s1_poison = set()  # (stream, slot)
        self.position = 0
        self.history = 0
        self.enabled_before = False


def run(args):
    base = read_tables(args.tables)
    tier_file = read_tables(args.tier_tables)
    num_channels, num_coarse = args.channels, args.coarse
    k1 = [base[TBL_K1][c] for c in range(num_channels)]
    k2 = [base[TBL_K2][s] for s in range(num_channels // SUBBAND_CHANNELS)]
    banks = {}
    for tier in TIERS:
        dmc = as_list(tier_file[(tier << 4) | TBL_DMC])
        dmf = as_list(tier_file[(tier << 4) | TBL_DMF])
        thresh = as_list(tier_file[(tier << 4) | TBL_THRESH])
        # Bank 1 holds a lower tier 1 DMC and tier 2 DMF, which the swap at block 20 brings in
        dmc1 = [v * 7 // 8 for v in dmc] if tier == 1 else dmc
        dmf1 = [v * 15 // 16 for v in dmf] if tier == 2 else dmf
        banks[tier] = [Bank(k1, k2, dmc, dmf, thresh), Bank(k1, k2, dmc1, dmf1, thresh)]

    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    blocks = schedule(args.blocks)
    tiers = {tier: Tier(tier, num_channels, num_coarse) for tier in TIERS}

    stimulus = open(out / "tier_stimulus.txt", "w", encoding="ascii")
    expect = open(out / "tier_expected.txt", "w", encoding="ascii")
    stimulus.write(f"config {num_channels} {num_coarse} {args.seed} {TM_TILES} {S1_BLOCKS} {MASK_FRAC}\n")
    for tier in TIERS:
        stimulus.write(f"rings {tier} {TM_BASE[tier]:x} {tier_tiles(tier)} {S1_BASE[tier]:x} {S1_BLOCKS}\n")
    for b, name in ((0, "bank0"), (1, "bank1")):
        for tier in TIERS:
            bank = banks[tier][b]
            for table_id, values in ((TBL_DMC, bank.dmc), (TBL_DMF, bank.dmf), (TBL_THRESH, bank.thresh)):
                for entry, value in enumerate(values):
                    stimulus.write(f"table {b} {(tier << 4) | table_id} {entry} {int(value):x}\n")
    for c in range(num_channels):
        stimulus.write(f"table 0 {TBL_K1} {c} {k1[c]:x}\n")
    for s, value in enumerate(k2):
        stimulus.write(f"table 0 {TBL_K2} {s} {value:x}\n")

    counts = {"passes": 0, "flagged": 0, "unflagged": 0, "faults": 0, "beats": 0}
    for b in blocks:
        index = b["index"]
        n = b["number"]

        # Base readout with tile and spectrum masks, a masked sample adding 0
        raw = base_samples(index, num_channels, args.seed)
        spectrum_mask = np.zeros(BLOCK, dtype=bool)
        for start, count in b["masks"]:
            spectrum_mask[start:start + count] = True
        readout = np.where(spectrum_mask[None, :], 0, raw)
        for t in range(TILES_PER_BLOCK):
            for c in range(num_channels):
                if channel_masked(index + TILE * t, c, args.seed):
                    readout[c, TILE * t:TILE * (t + 1)] = 0

        enables = "".join("1" if b["enable"][k] else "0" for k in TIERS)
        history = "".join("1" if b["history"][k] else "0" for k in TIERS)
        flush = "".join("1" if b["flush"][k] else "0" for k in TIERS)
        stimulus.write(f"block {n} {index} {int(b['stream_start'])} {b['bank']} {enables} {history} {flush}\n")
        for start, count in b["masks"]:
            stimulus.write(f"mask {start} {count}\n")

        for tier in TIERS:
            state = tiers[tier]
            newly = b["enable"][tier] and not state.enabled_before
            state.enabled_before = b["enable"][tier]
            if not b["enable"][tier]:
                continue
            bank = banks[tier][b["bank"]]
            D, L = state.factor, state.length
            J = index // D
            if b["stream_start"] or newly or b["history"][tier]:
                state.history = J
            H = state.history

            # Tier samples and tier spectrum masks of the block
            sums = readout.reshape(num_channels, L, D).sum(axis=2)
            tier_samples = sat127((sums + (1 << (state.shift - 1))) >> state.shift)
            tier_mask = spectrum_mask.reshape(L, D).all(axis=1)
            for t in range(L):
                state.samples[J + t] = tier_samples[:, t]
            state.masked_at[J:J + L] = tier_mask

            # Failures of this pass
            failed_parts = {part for kind, k, part in b["fails"] if kind == "tm" and k == tier}
            failed_streams = {q for kind, k, q in b["fails"] if kind == "s1" and k == tier}
            failed_groups = {g for kind, k, g in b["fails"] if kind == "group" and k == tier}
            failed_channels = {c for kind, k, c in b["fails"] if kind == "read" and k == tier}

            # Ring writes of the block's tier tiles: a beat per channel for each run of parts, data in its last part
            part_bytes = TILE // D
            empty_base = spectrum_mask.reshape(TILES_PER_BLOCK, TILE).all(axis=1)
            beats = 0
            empty_count = 0
            for m in range(TILES_PER_BLOCK // D):
                number = state.tiles_made + m
                slot = number % state.tiles
                key = (J + TILE * m) // TILE
                state.tile_number[key] = number
                state.poisoned_tiles.discard(key)
                state.empty_tiles.discard(key)
                data_parts = [part for part in range(D) if not empty_base[m * D + part]]
                runs = tier_writes(data_parts, D)
                if not runs:
                    state.empty_tiles.add(key)
                    state.empty_made += 1
                    empty_count += 1
                run_ends = {m * D + high for _, high in runs}
                for base_tile in sorted(failed_parts):
                    if base_tile // D == m and base_tile not in run_ends:
                        sys.exit(f"tier_check: ERROR tier {tier} block {n}: base tile {base_tile} writes nothing, "
                                 "so its write cannot fail")
                    if base_tile // D == m:
                        state.poisoned_tiles.add(key)
                        stimulus.write(f"fail tm {tier} {base_tile}\n")
                for low, high in runs:
                    state.kinds[run_kind(low, high, data_parts)] += 1
                    beats += num_channels
                    if n not in BEAT_BLOCKS:
                        continue
                    first_byte = low * part_bytes
                    end_byte = (high + 1) * part_bytes
                    strobe = ((1 << (end_byte - first_byte)) - 1) << first_byte
                    for c in range(num_channels):
                        addr = TM_BASE[tier] + 32 * (slot * num_channels + c)
                        data = np.zeros(end_byte - first_byte, dtype=np.int64)
                        if high in data_parts:
                            data[-part_bytes:] = tier_samples[c, TILE * m + high * part_bytes:TILE * m + end_byte]
                        text = "".join(f"{int(v) & 0xFF:02x}" for v in data[::-1])
                        expect.write(f"tm {tier} {n} {addr:x} {strobe:08x} {text}\n")
                        counts["beats"] += 1
            expect.write(f"tmcount {tier} {n} {beats} {empty_count}\n")
            state.tiles_made += TILES_PER_BLOCK // D

            # Stage 1: the tier samples J - 512 ... J + L - 1, zero before Hk, in an empty or poisoned tile and
            # in a failed read. Only a poisoned tile of the block's own faults the pass.
            fault = bool(failed_streams)
            span = np.arange(J - S1_REACH, J + L)
            window = np.zeros((num_channels, len(span)), dtype=np.int64)
            subband_failed = set()
            for k, x in enumerate(span):
                if x < H:
                    continue
                key = x // TILE
                if key in state.empty_tiles:
                    continue
                if key in state.poisoned_tiles:
                    if x >= J:
                        fault = True
                    continue
                window[:, k] = state.samples[x]
            for c in failed_channels:
                # The failed read is of the block's first tier tile, channel c
                key = J // TILE
                if key in state.empty_tiles:
                    sys.exit(f"tier_check: ERROR tier {tier} block {n}: a failed read of an empty tier tile")
                if key not in state.poisoned_tiles:
                    stimulus.write(f"fail read {tier} {state.tile_number[key]} {c}\n")
                    window[c, (key * TILE - (J - S1_REACH)):(key * TILE - (J - S1_REACH)) + TILE] = 0
                    subband_failed.add(c // SUBBAND_CHANNELS)
                    fault = True
            delta1 = bank.delta1()
            s1 = np.zeros((state.groups, state.subbands, L), dtype=np.int64)
            for d in range(state.groups):
                for s in range(state.subbands):
                    total = np.zeros(L, dtype=np.int64)
                    for c in range(s * SUBBAND_CHANNELS, (s + 1) * SUBBAND_CHANNELS):
                        start = S1_REACH - delta1[d, c]
                        total += window[c, start:start + L]
                    s1[d, s] = wrap(total, 16)
            P = state.position
            slot = (P % state.ring) // S1_SLOT
            for d in range(state.groups):
                for s in range(state.subbands):
                    q = d * state.subbands + s
                    if P % S1_SLOT == 0:
                        state.s1_poison.discard((q, slot))
                    if q in failed_streams or s in subband_failed:
                        state.s1_poison.add((q, slot))
                    state.s1[q, J:J + L] = s1[d, s]
                    state.formed[q, J:J + L] = True
                    text = "".join(f"{int(v) & 0xFFFF:04x}" for v in s1[d, s][::-1])
                    addr = S1_BASE[tier] + 512 * q * S1_BLOCKS + 32 * ((P % state.ring) // 16)
                    expect.write(f"s1 {tier} {n} {q} {addr:x} {text}\n")
            for q in failed_streams:
                stimulus.write(f"fail s1 {tier} {q}\n")
            for g in failed_groups:
                stimulus.write(f"fail group {tier} {g}\n")

            # Stage 2, lead-in first
            delta2, top = bank.delta2()
            poisoned_group = set()
            for d in range(state.groups):
                for s in range(state.subbands):
                    high = int(top[d * FINE_PER_COARSE, s])
                    last = min(J + L + 127 - high, J + L - 1)
                    for x in range(J - LEAD - high, last + 1):
                        position = P + x - J
                        if position >= 0 and (d * state.subbands + s, (position % state.ring) // S1_SLOT) \
                                in state.s1_poison:
                            poisoned_group.add(d)
            # Masked tier spectra from Hk on, and each stream's sums by tier time, as running arrays
            origin = J - LEAD - DELAY2_MAX
            times = np.arange(origin, J + L)
            masked = state.masked_at[origin:J + L] & (times >= H)
            masked_prefix = np.concatenate(([0], np.cumsum(masked)))
            now = np.arange(J - LEAD, J + L)
            for T in range(state.trials):
                d = T // FINE_PER_COARSE
                reach = int(delta2[T].max())
                group_bad = d in poisoned_group or d in failed_groups
                trial_fault = fault or group_bad
                flag = (now - reach - DELAY1_MAX < H) | group_bad
                count = masked_prefix[now - origin + 1] - masked_prefix[now - reach - origin]
                flag |= 256 * count > MASK_FRAC * (reach + 1)
                total = np.zeros(len(now), dtype=np.int64)
                for s in range(state.subbands):
                    q = d * state.subbands + s
                    place = now - int(delta2[T, s])
                    if np.any(~state.formed[q, place] & ~flag):
                        sys.exit(f"tier_check: ERROR tier {tier} block {n}: a sum that an unflagged sample "
                                 "needs was never formed")
                    total += state.s1[q, place]
                value = np.where(flag, 0, wrap(total, 18))
                counts["flagged"] += int(flag.sum())
                counts["unflagged"] += int((~flag).sum())
                words = (flag.astype(np.int64) << 18) | (value & 0x3FFFF)
                text = "".join(f"{int(w):05x}" for w in words[::-1])
                expect.write(f"dd {tier} {n} {T} {int(trial_fault)} {text}\n")
                counts["faults"] += trial_fault
            state.position += L
            counts["passes"] += 1
        stimulus.write("end\n")
        if (n + 1) % 20 == 0:
            print(f"tier_check: {n + 1} blocks, {counts['passes']} passes", flush=True)

    stimulus.close()
    expect.close()
    print(f"tier_check: {len(blocks)} blocks, {counts['passes']} passes, {counts['beats']} ring beats, "
          f"{counts['unflagged']} unflagged and {counts['flagged']} flagged samples, "
          f"{counts['faults']} faulted trials")
    missing = []
    for tier in TIERS:
        state = tiers[tier]
        kinds = ", ".join(f"{count} {kind}" for kind, count in state.kinds.items())
        print(f"tier_check: tier {tier}: {state.tiles_made} tier tiles in {state.tiles} slots, "
              f"{state.empty_made} of them empty, stage-1 position {state.position} of {state.ring}")
        print(f"tier_check: tier {tier}: ring writes {kinds}")
        # An inner gap needs a data part on both sides, so tier 1 cannot have one
        needed = ("leading", "trailing") + (("gap",) if state.factor > 2 else ())
        missing += [f"tier {tier} {kind}" for kind in needed if state.kinds[kind] == 0]
        if state.empty_made == 0:
            missing.append(f"tier {tier} empty tier tile")
    if missing:
        print(f"tier_check: ERROR the stimulus makes no {', '.join(missing)} case")
        return 1
    return 0


def main():
    root = Path(__file__).resolve().parent.parent.parent
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="folder for tier_stimulus.txt and tier_expected.txt")
    parser.add_argument("--channels", type=int, default=256)
    parser.add_argument("--coarse", type=int, default=8)
    parser.add_argument("--blocks", type=int, default=80)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tables", default=root / "dv" / "tests" / "cases" / "tables_reduced.txt")
    parser.add_argument("--tier-tables", default=root / "dv" / "tests" / "cases" / "tables_tiers_reduced.txt")
    return run(parser.parse_args())


if __name__ == "__main__":
    sys.exit(main())
