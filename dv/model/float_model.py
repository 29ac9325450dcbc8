#!/usr/bin/env python3
"""Floating-point model of the Chilwa-SPS search."""

import argparse
import math
import os
import sys

import numpy as np

BLOCK = 256
TILE = 32
SUBBAND = 32
FINE = 16
DELAY1_MAX = 511
DELAY2_MAX = 7936
SPREAD_MAX = 128
WARM_FULL = 64
WIDTHS = [1, 2, 4, 8, 16, 32, 64]
SWEEP_MAX = 8191
SPAN_BLOCKS = 2
SPAN_SWEEP = 2560
FLAG_VETO = 0x01
FLAG_STORM = 0x08

# Tier k sums 2^k spectra and shifts the sum right by TIER_SHIFTS[k]
TIERS = (1, 2, 3)
TIER_SHIFTS = {1: 1, 2: 1, 3: 2}
TIER_SELECT_SHIFT = 4
TIER_LEAD = 64
SUPER_BLOCK = 256
TIER_FLAG_SHIFT = 5
DM_SCALE = 16
# Top DM of the default base tables by channel count, which the tier k tables continue from M 2^(k - 1) to M 2^k
DEFAULT_TOP_DM = {256: 128.0, 1024: 1000.0}

DEFAULTS = {
    "num_channels": 256,
    "num_coarse": 8,
    "alpha_shift": 6,
    "clip_sq": 0x40,
    "sat_level": 0xFF,
    "seed_var": 25600,
    "kurt_low": 0,
    "kurt_high": 0,
    "zero_dm_sq": 0,
    "bxs_min_count": 0x80,
    "bxs_clip": 0x30,
    "out_frac": 0x1A,
    "mask_frac": 0x80,
    "delta_dm": 8,
    "delta_t": 16,
}


def log(text):
    print(f"float_model: {text}", flush=True)


class Settings:
    def __init__(self, values, tables):
        self.__dict__.update(values)
        channels = self.num_channels
        coarse = self.num_coarse
        self.chmask = np.zeros(channels, dtype=bool)
        self.k1 = np.zeros(channels, dtype=np.int64)
        self.k2 = np.zeros(channels // SUBBAND, dtype=np.int64)
        self.dmc = np.zeros(coarse, dtype=np.int64)
        self.dmf = np.zeros(FINE * coarse, dtype=np.int64)
        self.tier_dmc = {k: np.zeros(coarse // 2, dtype=np.int64) for k in TIERS}
        self.tier_dmf = {k: np.zeros(FINE * coarse // 2, dtype=np.int64) for k in TIERS}
        for table, entry, value in tables:
            target = [self.chmask, self.k1, self.k2, self.dmc, self.dmf, None][table] \
                if table < 6 else None
            if target is not None and entry < len(target):
                target[entry] = (value & 1) if table == 0 else (value & 0xFFFF)

            # Tier tables carry the tier in bits 5:4 of the table number
            tier = table >> TIER_SELECT_SHIFT
            kind = table & 7
            if tier in TIERS and kind in (3, 4):
                target = self.tier_dmc[tier] if kind == 3 else self.tier_dmf[tier]
                if entry < len(target):
                    target[entry] = value & 0xFFFF

    @property
    def num_dms(self):
        return FINE * self.num_coarse

    def table_delays(self, dmc, dmf, trial):
        """Total delay of every channel for one trial of the given DMC and DMF tables."""
        coarse = trial // FINE
        delta1 = np.minimum(DELAY1_MAX, (dmc[coarse] * self.k1 + 32768) >> 16)
        raw = np.minimum(DELAY2_MAX, (dmf[trial] * self.k2 + 32768) >> 16)
        top = np.minimum(DELAY2_MAX, (dmf[coarse * FINE + FINE - 1] * self.k2 + 32768) >> 16)
        delta2 = np.minimum(top, np.maximum(top - SPREAD_MAX, raw))
        return delta1 + np.repeat(delta2, SUBBAND), int(delta2.max())

    def delays(self, dm):
        """Total delay of every channel for one DM trial, as the tables give it."""
        return self.table_delays(self.dmc, self.dmf, dm)

    @property
    def tier_dms(self):
        return FINE * self.num_coarse // 2

    def has_tier(self, tier):
        return bool(self.tier_dmf[tier].any())

    def global_trial(self, tier, trial):
        return self.num_dms + self.tier_dms * (tier - 1) + trial

    def tier_of(self, global_trial):
        """Tier and trial within it of a global trial number above the base trials."""
        offset = global_trial - self.num_dms
        return 1 + offset // self.tier_dms, offset % self.tier_dms

    def tier_delays(self, tier, trial):
        """Total delay of every channel in tier samples for one trial of a tier."""
        return self.table_delays(self.tier_dmc[tier], self.tier_dmf[tier], trial)

    def sweep(self, dm):
        """Delay of the top channel in base spectra, which clustering follows, also for a global tier trial."""
        if dm >= self.num_dms:
            tier, trial = self.tier_of(dm)
            delays, _ = self.tier_delays(tier, trial)
            return int(delays[-1]) << tier
        delays, _ = self.delays(dm)
        return int(delays[-1])

    def tier_dm_range(self, tier):
        """Lowest and highest DM of a tier's DMF table in pc cm^-3, each entry counting DM / D."""
        return (float(self.tier_dmf[tier][0]) * (1 << tier) / DM_SCALE,
                float(self.tier_dmf[tier][-1]) * (1 << tier) / DM_SCALE)


def read_table_file(path):
    tables = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if not words or words[0].startswith("#"):
                continue
            tables.append((int(words[0]), int(words[1]), int(words[2], 16)))
    return tables


def read_settings(directory, args):
    values = dict(DEFAULTS)
    tables = []
    path = os.path.join(directory, "settings.txt")
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if not words:
                    continue
                if words[0] == "table":
                    tables.append((int(words[1]), int(words[2]), int(words[3], 16)))
                else:
                    values[words[0]] = int(words[1])
    if args.channels:
        values["num_channels"] = args.channels
    if args.coarse:
        values["num_coarse"] = args.coarse
    if args.tables:
        tables = read_table_file(args.tables)
    if not tables:
        raise SystemExit("float_model: no delay tables (settings.txt or --tables)")
    return Settings(values, tables)


class Schedule:
    """Table sets in force per block, from the first set and each switch block on."""

    def __init__(self, settings, path):
        self.starts = []
        self.sets = [settings]
        self.history = []
        self.flush = []
        if not os.path.exists(path):
            return
        values = {key: value for key, value in settings.__dict__.items()
                  if not isinstance(value, np.ndarray)}
        current = None
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if not words:
                    continue
                if words[0] == "switch":
                    current = []
                    self.starts.append(int(words[1]))
                    self.history.append(bool(int(words[2])))
                    self.flush.append(bool(int(words[3])))
                    self.sets.append(current)
                elif words[0] == "table" and current is not None:
                    current.append((int(words[1]), int(words[2]), int(words[3], 16)))
        self.sets = [self.sets[0]] + [Settings(values, tables) for tables in self.sets[1:]]

    def set_at(self, index):
        """Number of the table set in force for the block of a spectrum index."""
        number = 0
        for k, start in enumerate(self.starts):
            if start <= index:
                number = k + 1
        return number

    def history_start(self, index, stream_start):
        """Latest history start at or before a spectrum index."""
        start = stream_start
        for switch, history in zip(self.starts, self.history):
            if history and stream_start <= switch <= index:
                start = max(start, switch)
        return start

    def flushed(self):
        return [start for start, flush in zip(self.starts, self.flush) if flush]


def read_spectra(path, channels):
    indices = []
    rows = []
    with open(path) as handle:
        for line in handle:
            words = line.split()
            if len(words) != 2:
                continue
            indices.append(int(words[0]))
            rows.append(np.frombuffer(bytes.fromhex(words[1]), dtype=np.uint8))
    if not rows:
        raise SystemExit("float_model: no spectra in the dump")
    first = min(indices)
    length = max(indices) - first + 1
    data = np.zeros((length, channels), dtype=np.float64)
    present = np.zeros(length, dtype=bool)
    for index, row in zip(indices, rows):
        data[index - first, :len(row)] = row[:channels]
        present[index - first] = True
    return first, data, present


def read_lost(path, first, data_shape):
    """Samples that never reached the block, as a mask over the spectra."""
    lost = np.zeros(data_shape, dtype=bool)
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) != 3:
                    continue
                row = int(words[0]) - first
                if 0 <= row < data_shape[0]:
                    lost[row, int(words[1]):int(words[1]) + int(words[2])] = True
    return lost


def read_pulses(path):
    pulses = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                words = line.split()
                if len(words) == 4:
                    pulses.append({"index": int(words[0]), "dm": int(words[1]),
                                   "width": int(words[2]), "amplitude": float(words[3])})
    return pulses


def read_storms(directory, candidates):
    """Blocks vetoed for a storm, as the reference model found them, or else from the dump's veto records."""
    path = os.path.join(directory, "storms.txt") if directory else None
    if path and os.path.exists(path):
        with open(path) as handle:
            return [int(line) for line in handle if line.strip()], "the reference model"
    return [c["peak"] for c in candidates
            if c["flags"] & (FLAG_VETO | FLAG_STORM) == FLAG_VETO | FLAG_STORM], "the veto records"


def read_candidates(path):
    candidates = []
    if os.path.exists(path):
        with open(path) as handle:
            for line in handle:
                word = line.strip()
                if not word:
                    continue
                raw = int(word, 16).to_bytes(32, "big")[::-1]

                # A tier record gives its width in tier samples and its tier in flags bits 6:5
                tier = (raw[11] >> TIER_FLAG_SHIFT) & 3
                candidates.append({
                    "tier": tier,
                    "base_width": raw[10] << tier,
                    "peak": int.from_bytes(raw[0:8], "little"),
                    "dm": int.from_bytes(raw[8:10], "little"),
                    "width": raw[10],
                    "flags": raw[11],
                    "snr": int.from_bytes(raw[12:14], "little") / 256.0,
                    "hits": int.from_bytes(raw[14:16], "little"),
                    "dm_low": int.from_bytes(raw[16:18], "little"),
                    "dm_high": int.from_bytes(raw[18:20], "little"),
                    "time_low": int.from_bytes(raw[20:22], "little", signed=True),
                    "time_high": int.from_bytes(raw[22:24], "little", signed=True),
                    "sequence": int.from_bytes(raw[24:28], "little"),
                })
    return candidates


def normalize(settings, data, present, lost, first, schedule):
    """Running mean and variance per channel, in units of 16 per standard deviation."""
    length, channels = data.shape
    clip = settings.clip_sq / 4.0
    mean = np.zeros(channels)
    variance = np.zeros(channels)
    warm = np.zeros(channels, dtype=np.int64)
    seeded = np.zeros(channels, dtype=bool)
    output = np.zeros((length, channels))
    spectrum_mask = ~present | lost.all(axis=1)
    tile_r = np.zeros((TILE, channels))
    tile_used = np.zeros((TILE, channels), dtype=bool)
    tile_clipped = np.zeros((TILE, channels), dtype=bool)

    for i in range(length):
        x = data[i]
        chmask = schedule.sets[schedule.set_at(first + i)].chmask
        usable = present[i] & ~lost[i] & ~chmask & (x < settings.sat_level)
        seeding = usable & ~seeded
        active = usable & seeded
        mean[seeding] = x[seeding]
        variance[seeding] = settings.seed_var / 256.0
        warm[seeding] = 1
        seeded |= seeding

        deviation = x - mean
        sigma = np.sqrt(np.maximum(variance, 1e-12))
        r = np.where(active, 16.0 * deviation / sigma, 0.0)
        clipped = active & (warm >= WARM_FULL) & (deviation ** 2 > clip * variance)
        update = active & ~clipped

        # Step shift, shorter during warm-up
        step = np.minimum(settings.alpha_shift, np.floor(np.log2(np.maximum(warm, 1))) + 1)
        step = np.where(warm >= WARM_FULL, settings.alpha_shift, step)
        alpha = np.power(2.0, -step)
        mean = np.where(update, mean + alpha * deviation, mean)
        variance = np.where(update, variance + alpha * (deviation ** 2 - variance), variance)
        warm = np.where(update, np.minimum(WARM_FULL, warm + 1), warm)
        n = np.where(update, r, 0.0)
        output[i] = n

        # Zero-DM test
        count = np.count_nonzero(active)
        total = n.sum()
        if settings.zero_dm_sq and total > 0 and 4 * total * total > settings.zero_dm_sq * count * 256:
            spectrum_mask[i] = True

        # Tile statistic and reseeding
        position = i % TILE
        tile_r[position] = r
        tile_used[position] = active
        tile_clipped[position] = clipped
        if position == TILE - 1:
            start = i - TILE + 1
            k = tile_used.sum(axis=0)
            s2 = (tile_r ** 2 * tile_used).sum(axis=0)
            s4 = (tile_r ** 4 * tile_used).sum(axis=0)
            masked = k < 16
            if settings.kurt_high:
                masked |= 16 * k * s4 > settings.kurt_high * s2 * s2
            masked |= 16 * k * s4 < settings.kurt_low * s2 * s2
            output[start:i + 1, masked] = 0.0
            reseed = seeded & (k >= 16) & (tile_clipped.sum(axis=0) == k)
            seeded &= ~reseed
            tile_used[:] = False
            tile_clipped[:] = False

    output[spectrum_mask] = 0.0
    return output, spectrum_mask


def next_statistics(settings, values, stats, clip_off, hold=True):
    """Statistics of the next block and its clip state, from one block's unflagged samples."""
    mu, sigma, valid = stats
    if valid and not clip_off:
        inside = np.abs(values - mu) <= settings.bxs_clip / 16.0 * sigma
    else:
        inside = np.ones(values.shape, dtype=bool)
    kept = values[inside]
    clip_off_next = 256 * (len(values) - len(kept)) > settings.out_frac * len(values)
    if len(kept) == 0 or len(kept) < settings.bxs_min_count or kept.std() <= 0:
        return (0.0, 0.0, False), clip_off_next

    # Hold the mean between zero and the mean in use, widened by a quarter of sigma
    next_mu = kept.mean()
    if valid and hold:
        next_mu = min(max(next_mu, min(mu, 0.0) - sigma / 4), max(mu, 0.0) + sigma / 4)
    return (next_mu, kept.std(), True), clip_off_next


class VetoSpan:
    """Span of the last storm veto before each block."""

    def __init__(self, storms):
        self.storms = sorted(set(storms))

    def end_before(self, block_index):
        """Last index of the last storm-vetoed block before a block, or None."""
        earlier = [storm for storm in self.storms if storm < block_index]
        return earlier[-1] + BLOCK - 1 if earlier else None

    def absorbing(self, block_index):
        """Tell whether a block is one of the absorbing blocks after a storm veto."""
        end = self.end_before(block_index)
        return end is not None and block_index - (end + 1) < SPAN_BLOCKS * BLOCK

    def holds(self, block_index, time, width, sweep):
        """Tell whether a boxcar holds a vetoed spectrum where the span absorbs, so its hit is a span hit.

        The span absorbs in the absorbing blocks, and in every later block in a trial whose sweep is short.
        """
        end = self.end_before(block_index)
        if end is None or not (self.absorbing(block_index) or sweep < SPAN_SWEEP):
            return False
        return time - sweep - width + 1 <= end


class Search:
    def __init__(self, settings, first, normalized, spectrum_mask, schedule, span=None):
        self.settings = settings
        self.schedule = schedule
        self.span = span or VetoSpan([])
        self.first = first
        self.history_start = first - first % BLOCK
        self.offset = first - self.history_start
        self.normalized = normalized
        self.spectrum_mask = spectrum_mask
        self.length = normalized.shape[0] + self.offset
        self.padded = np.zeros((normalized.shape[1], self.length))
        self.padded[:, self.offset:] = normalized.T
        self.cache = {}

    def series(self, dm):
        """Dedispersed series, its flags and the statistics in use for every block."""
        if dm in self.cache:
            return self.cache[dm]
        settings = self.settings
        schedule = self.schedule
        length = self.length
        series = np.zeros(length)
        flags = np.zeros(length, dtype=bool)
        times = np.arange(length)
        mask = np.zeros(length)
        mask[self.offset:] = self.spectrum_mask

        # Each run of blocks with the tables they were started with, from their history start
        cuts = sorted({0, length} | {start - self.history_start for start in schedule.starts
                                     if 0 < start - self.history_start < length})
        for low_time, high_time in zip(cuts[:-1], cuts[1:]):
            index = self.history_start + low_time
            delays, reach = schedule.sets[schedule.set_at(index)].delays(dm)
            history = schedule.history_start(index, self.history_start) - self.history_start
            for channel, delay in enumerate(delays):
                source_low = max(low_time - delay, history)
                if source_low >= high_time - delay:
                    continue
                series[source_low + delay:high_time] += \
                    self.padded[channel, source_low:high_time - delay]

            # Flag samples whose sweep reaches before the history start or into masked spectra
            span = reach
            part = times[low_time:high_time]
            block_mask = np.where(times >= history, mask, 0.0)
            running = np.concatenate(([0.0], np.cumsum(block_mask)))
            masked = running[part + 1] - running[np.maximum(0, part - span)]
            flags[low_time:high_time] = (part - reach - DELAY1_MAX < history) | \
                (256 * masked > settings.mask_frac * (span + 1))
        series[flags] = 0.0

        # Statistics per block, each from the previous one, with the mean unheld where the trial reaches a
        # storm-vetoed spectrum
        blocks = length // BLOCK
        stats = [(0.0, 0.0, False)]
        clip_off_next = False
        for block in range(blocks):
            chunk = series[block * BLOCK:(block + 1) * BLOCK]
            usable = ~flags[block * BLOCK:(block + 1) * BLOCK]
            index = self.history_start + block * BLOCK
            end = self.span.end_before(index)
            hold = end is None or index - self.sweep(dm, index) > end
            following, clip_off_next = next_statistics(settings, chunk[usable], stats[-1], clip_off_next, hold)
            stats.append(following)
        result = (series, flags, stats)
        self.cache[dm] = result
        return result

    def sweep(self, dm, index):
        """Sweep of a trial with the tables of the block at an index."""
        return self.schedule.sets[self.schedule.set_at(index)].sweep(dm)

    def best(self, dm, start, end):
        """Largest boxcar S/N whose boxcar overlaps spectra start to end."""
        series, flags, stats = self.series(dm)
        start -= self.history_start
        end -= self.history_start
        best = None
        prefix = np.concatenate(([0.0], np.cumsum(series)))
        flagged = np.concatenate(([0], np.cumsum(flags)))
        cuts = [start - self.history_start for start in self.schedule.flushed()]
        for width in WIDTHS:
            for last in range(max(width - 1, start), min(len(series), end + width)):
                first = last - width + 1
                if flagged[last + 1] - flagged[first] != 0:
                    continue
                if any(first < cut <= last for cut in cuts):
                    continue
                mu, sigma, valid = stats[last // BLOCK]
                if not valid:
                    continue
                box = prefix[last + 1] - prefix[first]
                snr = (box - width * mu) / (sigma * math.sqrt(width))
                if best is None or snr > best[0]:
                    best = (snr, last + self.history_start, width)
        return best


class TierSearch:
    """Search of one tier: tier samples, dedispersion, statistics per super-block, boxcars."""

    def __init__(self, settings, tier, first, normalized, spectrum_mask, schedule):
        self.settings = settings
        self.schedule = schedule
        self.tier = tier
        self.factor = 1 << tier
        factor = self.factor
        stream_start = first - first % BLOCK
        self.base_start = stream_start
        self.history_start = stream_start // factor
        offset = first - stream_start
        channels = normalized.shape[1]

        # Sum the base spectra of each tier sample, leaving partly masked ones unscaled
        length = (normalized.shape[0] + offset) // factor
        base = np.zeros((length * factor, channels))
        used = min(normalized.shape[0], length * factor - offset)
        base[offset:offset + used] = normalized[:used]
        self.samples = base.reshape(length, factor, channels).sum(axis=1).T \
            / float(1 << TIER_SHIFTS[tier])
        mask = np.zeros(length * factor, dtype=bool)
        mask[offset:offset + used] = spectrum_mask[:used]
        self.mask = mask.reshape(length, factor).all(axis=1)
        self.length = length
        self.cache = {}

    def series(self, trial):
        """Dedispersed tier series, its flags and the statistics in use per super-block."""
        if trial in self.cache:
            return self.cache[trial]
        settings = self.settings
        schedule = self.schedule
        factor = self.factor
        length = self.length
        series = np.zeros(length)
        flags = np.zeros(length, dtype=bool)
        times = np.arange(length)
        mask = self.mask.astype(np.float64)

        # Each run of blocks with its tables, from its history start
        cuts = sorted({0, length} | {(start - self.base_start) // factor
                                     for start in schedule.starts
                                     if 0 < (start - self.base_start) // factor < length})
        for low_time, high_time in zip(cuts[:-1], cuts[1:]):
            index = self.base_start + low_time * factor
            delays, reach = schedule.sets[schedule.set_at(index)].tier_delays(self.tier, trial)
            history = (schedule.history_start(index, self.base_start) - self.base_start) // factor
            for channel, delay in enumerate(delays):
                source_low = max(low_time - delay, history)
                if source_low >= high_time - delay:
                    continue
                series[source_low + delay:high_time] += \
                    self.samples[channel, source_low:high_time - delay]

            # Flag samples whose sweep reaches before the history start or into masked tier spectra
            part = times[low_time:high_time]
            block_mask = np.where(times >= history, mask, 0.0)
            running = np.concatenate(([0.0], np.cumsum(block_mask)))
            masked = running[part + 1] - running[np.maximum(0, part - reach)]
            flags[low_time:high_time] = (part - reach - DELAY1_MAX < history) | \
                (256 * masked > settings.mask_frac * (reach + 1))
        series[flags] = 0.0

        # Statistics per super-block of 256 tier samples, each from the previous one
        absolute = self.history_start + times
        number = absolute // SUPER_BLOCK - self.history_start // SUPER_BLOCK
        stats = [(0.0, 0.0, False)]
        clip_off_next = False
        for block in range(int(number[-1]) + 1 if length else 0):
            values = series[(number == block) & ~flags]
            following, clip_off_next = next_statistics(settings, values, stats[-1], clip_off_next)
            stats.append(following)
        result = (series, flags, stats, number)
        self.cache[trial] = result
        return result

    def best(self, trial, start, end):
        """Largest boxcar S/N overlapping base spectra start to end, its peak index and width."""
        series, flags, stats, number = self.series(trial)
        factor = self.factor
        start = start // factor - self.history_start
        end = end // factor - self.history_start
        best = None
        prefix = np.concatenate(([0.0], np.cumsum(series)))
        flagged = np.concatenate(([0], np.cumsum(flags)))
        cuts = [(cut - self.base_start) // factor for cut in self.schedule.flushed()]
        for width in WIDTHS:
            for last in range(max(width - 1, start), min(len(series), end + width)):
                first = last - width + 1
                if flagged[last + 1] - flagged[first] != 0:
                    continue
                if any(first < cut <= last for cut in cuts):
                    continue
                mu, sigma, valid = stats[number[last]]
                if not valid:
                    continue
                box = prefix[last + 1] - prefix[first]
                snr = (box - width * mu) / (sigma * math.sqrt(width))
                if best is None or snr > best[0]:
                    peak = (last + self.history_start) * factor + factor - 1
                    best = (snr, peak, width)
        return best


def self_check(args):
    """Recover synthetic pulses at known tier trials with the expected float S/N."""
    tables = read_table_file(args.tables) + read_table_file(args.tier_tables)
    values = dict(DEFAULTS)
    values["num_channels"] = args.channels or DEFAULTS["num_channels"]
    values["num_coarse"] = args.coarse or DEFAULTS["num_coarse"]
    settings = Settings(values, tables)
    channels = settings.num_channels
    passed = 0
    failed = 0

    def report(ok, text):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
        log(f"{'pass' if ok else 'FAIL'}: {text}")

    # Veto span: storm vetoes of blocks 768 and 1280, an overflow veto of block 2048
    storms, _ = read_storms(None, [{"peak": 768, "flags": FLAG_VETO | FLAG_STORM},
                                 {"peak": 1280, "flags": FLAG_VETO | FLAG_STORM | 0x10},
                                 {"peak": 2048, "flags": FLAG_VETO | 0x10}])
    span = VetoSpan(storms)
    report(span.storms == [768, 1280], f"storm vetoes {span.storms}, the overflow veto left out")
    report(span.end_before(1024) == 1023 and span.end_before(1280) == 1023 and span.end_before(1536) == 1535,
           "a later storm veto moves E")
    report([span.absorbing(index) for index in (768, 1024, 1280, 1536, 1792, 2048, 2304)]
           == [False, True, True, True, True, False, False], "two absorbing blocks after each storm veto")
    report(span.holds(1024, 1130, 8, 100) and not span.holds(1024, 1131, 8, 100),
           "span hit on both sides of the bound")
    report(not span.holds(2048, 2100, 1, 8000), "no span hit in the third block after a veto")
    kept = np.array([6.0, -2.0] * 128)
    held, _ = next_statistics(settings, kept, (0.0, 4.0, True), False)
    unheld, _ = next_statistics(settings, kept, (0.0, 4.0, True), False, hold=False)
    report(held[0] == 1.0 and unheld[0] == 2.0 and held[1] == unheld[1] == 4.0,
           f"mean held to {held[0]}, unheld {unheld[0]}, sigma {held[1]} and {unheld[1]}")

    for tier in TIERS:
        factor = 1 << tier
        if not settings.has_tier(tier):
            report(False, f"tier {tier} has no tables")
            continue

        # Default tables: tier k covers M 2^(k - 1) to M 2^k, within one table step
        top = DEFAULT_TOP_DM.get(channels)
        if top is not None:
            low, high = settings.tier_dm_range(tier)
            step = (high - low) / (settings.tier_dms - 1)
            report(abs(low - top * factor / 2) <= step and abs(high - top * factor) <= step,
                   f"tier {tier}: DM {low:g} to {high:g}, expected {top * factor / 2:g} to {top * factor:g}")
            report(settings.sweep(settings.global_trial(tier, settings.tier_dms - 1)) > settings.sweep(settings.num_dms - 1),
                   f"tier {tier}: top trial sweeps further than the base's top trial")

        # Pulse in a trial at three quarters of the tier, after one full super-block of statistics
        trial = 3 * settings.tier_dms // 4 + 5
        delays, reach = settings.tier_delays(tier, trial)
        settled = reach + DELAY1_MAX + 2 * SUPER_BLOCK
        start_tier = (settled // SUPER_BLOCK + 1) * SUPER_BLOCK + 40
        length = (start_tier + 3 * SUPER_BLOCK) * factor
        width = 4 * factor
        start = start_tier * factor

        # Noise of 16 units per sample and a pulse of S/N 30 spread over every channel
        expected = 30.0
        amplitude = expected * 16.0 / math.sqrt(channels * width)
        for seed in (1, 2, 3):
            rng = np.random.default_rng(seed)
            data = rng.normal(0.0, 16.0, size=(length, channels))
            clean = np.zeros((length, channels))
            for channel, delay in enumerate(delays):
                row = start - factor * int(delay)
                clean[row:row + width, channel] = amplitude
            mask = np.zeros(length, dtype=bool)
            schedule = Schedule(settings, "")

            # Noise-free series must peak at the pulse with the exact sum
            if seed == 1:
                exact = TierSearch(settings, tier, 0, clean, mask, schedule)
                series, flags, stats, number = exact.series(trial)
                peak = int(np.argmax(series))
                height = amplitude * factor / (1 << TIER_SHIFTS[tier]) * channels
                report(peak in range(start_tier, start_tier + width // factor)
                       and abs(series[peak] - height) < 1e-6 and not flags[peak],
                       f"tier {tier}: noise-free trial {trial} peaks at tier sample {peak} "
                       f"with {series[peak]:.1f}, expected {start_tier} to "
                       f"{start_tier + width // factor - 1} with {height:.1f}")
                others = [exact.series(other)[0][start_tier - 64:start_tier + 64].max()
                          for other in range(settings.tier_dms) if abs(other - trial) > 2]
                report(max(others) < series[peak],
                       f"tier {tier}: every trial more than 2 away peaks lower "
                       f"({max(others):.1f} against {series[peak]:.1f})")

            search = TierSearch(settings, tier, 0, data + clean, mask, schedule)
            results = []
            for other in range(settings.tier_dms):
                found = search.best(other, start, start + width - 1)
                if found is not None:
                    results.append((found[0], other, found[1], found[2]))
            snr, best_trial, peak, best_width = max(results)
            global_trial = settings.global_trial(tier, best_trial)
            log(f"tier {tier} seed {seed}: best trial {best_trial} (global {global_trial}), "
                f"peak {peak}, width {best_width} tier samples, S/N {snr:.2f}, "
                f"expected trial {trial}, peak {start + width - 1}, S/N {expected:.2f}")
            report(abs(best_trial - trial) <= 1,
                   f"tier {tier} seed {seed}: trial {best_trial} within 1 of {trial}")
            report(abs(peak - (start + width - 1)) <= factor,
                   f"tier {tier} seed {seed}: peak {peak} within {factor} of {start + width - 1}")
            report(abs(snr - expected) <= args.self_check_tolerance * expected,
                   f"tier {tier} seed {seed}: S/N {snr:.2f} within "
                   f"{100 * args.self_check_tolerance:g}% of {expected:.2f}")
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


def matches(candidate, pulse, tolerance):
    reference = pulse["index"] + pulse["width"] - 1
    return (abs(candidate["dm"] - pulse["dm"]) <= 1
            and abs(candidate["peak"] - reference) <= pulse["width"] + pulse.get("late", 0)
            and abs(candidate["snr"] - pulse["snr"]) <= tolerance * pulse["snr"])


def associated(candidate, pulse, settings, schedule):
    """Tell whether the pulse would join the candidate's cluster as a hit, by its window or time range."""
    reference = pulse["index"] + pulse["width"] - 1
    peak_sweep = schedule.sets[schedule.set_at(candidate["peak"])].sweep(candidate["dm"])
    pulse_sweep = schedule.sets[schedule.set_at(reference)].sweep(pulse["dm"])
    width = max(candidate.get("base_width", candidate["width"]), pulse["width"])
    low = candidate["peak"] - max(0, peak_sweep - pulse_sweep) - settings.delta_t - width
    high = candidate["peak"] + max(0, pulse_sweep - peak_sweep) + settings.delta_t + width
    near = (candidate["peak"] + candidate["time_low"] - settings.delta_t <= reference
            <= candidate["peak"] + candidate["time_high"] + settings.delta_t)
    return (candidate["dm_low"] - settings.delta_dm <= pulse["dm"]
            <= candidate["dm_high"] + settings.delta_dm and (low <= reference <= high or near))


def read_settings_tables(args):
    """Base tables of a dump's settings, or of --tables."""
    if args.tables:
        return read_table_file(args.tables)
    tables = []
    with open(os.path.join(args.dump, "settings.txt")) as handle:
        for line in handle:
            words = line.split()
            if words and words[0] == "table":
                tables.append((int(words[1]), int(words[2]), int(words[3], 16)))
    return tables


def measure_tier(settings, tiers, pulse):
    """Float S/N of a pulse injected at a global tier trial, over that trial and the two beside it."""
    tier, trial = settings.tier_of(pulse["dm"])
    if tier not in tiers:
        return None
    search = tiers[tier]
    pulse["late"] = search.factor - 1
    best = None
    for other in range(max(0, trial - 1), min(settings.tier_dms, trial + 2)):
        found = search.best(other, pulse["index"], pulse["index"] + pulse["width"] - 1)
        if found is not None and (best is None or found[0] > best[0]):
            best = found
    return best


def main():
    root = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
    cases = os.path.join(root, "dv", "tests", "cases")
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("dump", nargs="?", help="folder written by the testbench's dump")
    parser.add_argument("--tables", help="table file, when the dump has no settings.txt")
    parser.add_argument("--tier-tables", help="tier table file, added to the dump's tables")
    parser.add_argument("--self-check", action="store_true",
                        help="recover synthetic pulses in each tier instead of reading a dump")
    parser.add_argument("--self-check-tolerance", type=float, default=0.10)
    parser.add_argument("--channels", type=int)
    parser.add_argument("--coarse", type=int)
    parser.add_argument("--min-snr", type=float, default=10.0)
    parser.add_argument("--detect-fraction", type=float, default=0.95)
    parser.add_argument("--snr-tolerance", type=float, default=0.05)
    parser.add_argument("--false-snr", type=float, default=8.0)
    parser.add_argument("--max-false", type=int, default=2)
    parser.add_argument("--require-strong", action="store_true",
                        help="fail when a pulse is below the minimum float S/N")
    parser.add_argument("--per-tier", action="store_true",
                        help="also require the detection fraction in each tier that holds pulses")
    parser.add_argument("--min-tier-pulses", type=int, default=0,
                        help="fail when a tier holds fewer pulses of the minimum float S/N")
    args = parser.parse_args()

    if args.self_check:
        args.tables = args.tables or os.path.join(cases, "tables_reduced.txt")
        args.tier_tables = args.tier_tables or os.path.join(cases, "tables_tiers_reduced.txt")
        log(f"self-check with {os.path.basename(args.tables)} and "
            f"{os.path.basename(args.tier_tables)}")
        return self_check(args)
    if not args.dump:
        parser.error("a dump folder is needed unless --self-check is given")

    settings = read_settings(args.dump, args)
    if args.tier_tables:
        settings = Settings({key: value for key, value in settings.__dict__.items()
                             if not isinstance(value, np.ndarray)},
                            read_settings_tables(args) + read_table_file(args.tier_tables))
    log(f"{settings.num_channels} channels, {settings.num_dms} DM trials")
    first, data, present = read_spectra(os.path.join(args.dump, "spectra.txt"),
                                        settings.num_channels)
    lost = read_lost(os.path.join(args.dump, "lost.txt"), first, data.shape)
    pulses = read_pulses(os.path.join(args.dump, "pulses.txt"))
    candidates = read_candidates(os.path.join(args.dump, "candidates.txt"))
    log(f"{data.shape[0]} spectra from index {first}, {len(pulses)} pulses, "
        f"{len(candidates)} records, {int(lost.sum())} samples lost")

    schedule = Schedule(settings, os.path.join(args.dump, "swaps.txt"))

    # Give every later table set the tier tables when the dump has none of its own
    for later in schedule.sets[1:]:
        for tier in TIERS:
            if not later.has_tier(tier):
                later.tier_dmc[tier] = settings.tier_dmc[tier].copy()
                later.tier_dmf[tier] = settings.tier_dmf[tier].copy()
    for start, history, flush in zip(schedule.starts, schedule.history, schedule.flush):
        log(f"switch block at {start}, history start {int(history)}, flush {int(flush)}")

    log("normalizing")
    normalized, spectrum_mask = normalize(settings, data, present, lost, first, schedule)
    storms, source = read_storms(args.dump, candidates)
    span = VetoSpan(storms)
    log(f"{len(span.storms)} storm vetoes from {source}")
    for storm in span.storms:
        log(f"storm veto of block {storm}, absorbing blocks {storm + BLOCK} and {storm + 2 * BLOCK}")
    search = Search(settings, first, normalized, spectrum_mask, schedule, span)
    tiers = {tier: TierSearch(settings, tier, first, normalized, spectrum_mask, schedule)
             for tier in TIERS if settings.has_tier(tier)}
    if tiers:
        log(f"tiers {', '.join(str(tier) for tier in tiers)}, "
            f"{settings.tier_dms} trials each from global trial {settings.num_dms}")

    # Float S/N of every injected pulse, over its DM trial and the two beside it
    #
    # A pulse whose best boxcar lies in an absorbing block and holds a vetoed spectrum is a span hit, which
    # clustering absorbs, so it is left out of the detection count.
    log("measuring injected pulses")
    for pulse in pulses:
        best = None
        best_dm = None
        if pulse["dm"] >= settings.num_dms:
            best = measure_tier(settings, tiers, pulse)
        for dm in range(max(0, pulse["dm"] - 1), min(settings.num_dms, pulse["dm"] + 2)):
            found = search.best(dm, pulse["index"], pulse["index"] + pulse["width"] - 1)
            if found is not None and (best is None or found[0] > best[0]):
                best = found
                best_dm = dm
        pulse["snr"] = best[0] if best else float("nan")
        pulse["absorbed"] = False
        if best is not None and best_dm is not None:
            _, last, width = best
            block = last - last % BLOCK
            pulse["absorbed"] = span.holds(block, last, width, search.sweep(best_dm, block))

    real = [c for c in candidates if not c["flags"] & FLAG_VETO]
    vetoes = len(candidates) - len(real)
    absorbed = [p for p in pulses if p["absorbed"]]
    eligible = [p for p in pulses if p["snr"] >= args.min_snr and not p["absorbed"]]
    weak = [p for p in pulses if not p["snr"] >= args.min_snr]
    found = 0
    for pulse in pulses:
        hits = [c for c in real if matches(c, pulse, args.snr_tolerance)]
        near = [c for c in real if associated(c, pulse, settings, schedule)]
        pulse["found"] = bool(hits)
        log(f"pulse at {pulse['index']} dm {pulse['dm']} width {pulse['width']}: "
            f"float snr {pulse['snr']:.2f}, "
            + (f"found at snr {hits[0]['snr']:.2f}" if hits else "not found"))
        if hits and pulse in eligible:
            found += 1
        if not hits:
            seen = ", ".join(f"dm {c['dm']} peak {c['peak']} snr {c['snr']:.2f}" for c in near)
            log(f"miss: pulse at {pulse['index']} dm {pulse['dm']} width {pulse['width']} "
                f"float snr {pulse['snr']:.2f}; nearby: {seen or 'none'}")
    false = [c for c in real if c["snr"] > args.false_snr
             and not any(associated(c, p, settings, schedule) for p in pulses)]
    for candidate in false:
        log(f"unmatched: seq {candidate['sequence']} dm {candidate['dm']} "
            f"peak {candidate['peak']} snr {candidate['snr']:.2f}")

    # Results
    passed = 0
    failed = 0

    def report(ok, text):
        nonlocal passed, failed
        if ok:
            passed += 1
        else:
            failed += 1
        log(f"{'pass' if ok else 'FAIL'}: {text}")

    report(len(pulses) > 0, f"{len(pulses)} injected pulses in the dump")
    for pulse in absorbed:
        log(f"absorbed: pulse at {pulse['index']} dm {pulse['dm']} lies in the veto span and is left out "
            f"of the detection count")
    for pulse in weak:
        log(f"weak: pulse at {pulse['index']} dm {pulse['dm']} has float snr {pulse['snr']:.2f} "
            f"and is left out of the detection count")
    if args.require_strong:
        report(not weak, f"{len(weak)} pulses below float S/N {args.min_snr}")
    needed = math.ceil(args.detect_fraction * len(eligible))
    report(len(eligible) > 0 and found >= needed,
           f"{found} of {len(eligible)} pulses found, {needed} needed")

    # Detection per tier, the base counted as tier 0
    def tier_of_pulse(pulse):
        return settings.tier_of(pulse["dm"])[0] if pulse["dm"] >= settings.num_dms else 0

    for tier in (0,) + TIERS:
        members = [p for p in eligible if tier_of_pulse(p) == tier]
        placed = [p for p in pulses if tier_of_pulse(p) == tier]
        hits = sum(1 for p in members if p["found"])
        name = "base" if tier == 0 else f"tier {tier}"
        if placed:
            log(f"{name}: {hits} of {len(members)} pulses found, {len(placed)} injected")
        if args.per_tier and members:
            tier_needed = math.ceil(args.detect_fraction * len(members))
            report(hits >= tier_needed, f"{name}: {hits} of {len(members)} pulses found, {tier_needed} needed")
        if args.min_tier_pulses and tier > 0:
            report(len(members) >= args.min_tier_pulses,
                   f"{name}: {len(members)} pulses of float S/N {args.min_snr} or more, "
                   f"{args.min_tier_pulses} needed")
    report(len(false) <= args.max_false,
           f"{len(false)} unmatched candidates above S/N {args.false_snr}, "
           f"{args.max_false} allowed ({vetoes} veto records)")
    print(f"{passed} passed, {failed} failed", flush=True)
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
