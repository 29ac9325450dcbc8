#!/usr/bin/env python3
"""Cluster a logged hit stream by the sweep window and time range rule and print the records."""

import argparse

BLOCK = 256
SLOTS = 32
QUEUE_DEPTH = 32
SHORT_LIST_MAX = 32
MAX_WIDTH = 64
NARROW_WIDTH = 8
RUN_SPAN = 224
SPAN_BLOCKS = 2
SPAN_SWEEP = 2560
HITS_MAX = 0xFFFF


class Cluster:
    def __init__(self, dm, time, width, snr, sweep):
        self.dm_low = self.dm_high = dm
        self.time_low = self.time_high = time
        self.count = 1
        self.peak = (dm, time, width, snr, sweep)
        self.sweep_high = sweep
        self.carried = False
        self.from_veto = False

    def covers(self, dm, time, width, sweep, delta_dm, delta_t):
        _, peak_time, peak_width, _, peak_sweep = self.peak
        span = max(width, peak_width)
        low = peak_time - max(0, peak_sweep - sweep) - delta_t - span
        high = peak_time + max(0, sweep - peak_sweep) + delta_t + span
        near = self.time_low - delta_t <= time <= self.time_high + delta_t
        return self.dm_low - delta_dm <= dm <= self.dm_high + delta_dm and (low <= time <= high or near)

    def add(self, dm, time, width, snr, sweep):
        self.dm_low = min(self.dm_low, dm)
        if dm > self.dm_high:
            self.dm_high = dm
            self.sweep_high = sweep
        self.time_low = min(self.time_low, time)
        self.time_high = max(self.time_high, time)
        self.count = min(HITS_MAX, self.count + 1)
        if snr > self.peak[3]:
            self.peak = (dm, time, width, snr, sweep)

    def reach(self, delta_t):
        return self.peak[1] + max(0, self.sweep_high - self.peak[4]) + delta_t + MAX_WIDTH


class Veto:
    def __init__(self, block, storm, overflow, hits):
        self.block = block
        self.storm = storm
        self.overflow = overflow
        self.hits = min(HITS_MAX, hits)


class EventTracker:
    """Storm events of one DM trial's scan: narrow hits apart and runs split at the run span.

    A span hit starts or extends the run of its trial, never splits it, and is not followed for
    narrow hits.
    """

    def __init__(self, delta_t):
        self.delta_t = delta_t
        self.dm = None

    def follow(self, dm, time, width, span=False):
        event = False
        if dm != self.dm:
            self.dm = dm
            self.run_first = time
            self.narrow_last = None
        elif time > self.run_last + self.delta_t:
            self.run_first = time
        elif not span and time - self.run_first >= RUN_SPAN:
            self.run_first = time
            event = True
        self.run_last = time
        if span:
            return False
        if width <= NARROW_WIDTH:
            if self.narrow_last is not None and time > self.narrow_last + self.delta_t:
                event = True
            self.narrow_last = time
        return event


class Replay:
    """Clustering of one hit stream, with storm and overflow vetoes, the short list and the veto span."""

    def __init__(self, delta_dm, delta_t, storm_limit):
        self.delta_dm = delta_dm
        self.delta_t = delta_t
        self.storm_limit = storm_limit
        self.records = []
        self.open = [None] * SLOTS
        self.parked = [None] * SLOTS
        self.short_list = []
        self.block = None
        self.absorbed = 0
        self.span_hits = 0
        self.span_end = None
        self.span_blocks = 0

    def start_block(self, index):
        stream_start = self.block is None or index != self.block + BLOCK
        self.block = index
        self.queue = []
        self.queue_full = False
        self.events = 0
        self.hits = 0
        self.overflow = False
        self.tracker = EventTracker(self.delta_t)
        self.queue_listed = []
        self.open = [None] * SLOTS

        # Queue the clusters carried into a stream start, unlisted, and reopen them otherwise
        if stream_start:
            self.short_list = []
            self.span_blocks = 0
            self.span_end = None
            for cluster in self.parked:
                if cluster is not None:
                    self.enqueue(cluster)
        else:
            self.open = self.parked
        self.parked = [None] * SLOTS
        self.absorbing = self.span_blocks > 0

    def enqueue(self, cluster):
        if len(self.queue) < QUEUE_DEPTH:
            self.queue.append(cluster)
        else:
            self.overflow = True

    def close(self, slot):
        cluster = self.open[slot]
        self.open[slot] = None
        if cluster.peak[1] >= self.block and cluster.time_high + self.delta_t >= self.block + BLOCK:
            cluster.carried = True
            self.parked[slot] = cluster
        else:
            self.enqueue(cluster)
            self.queue_listed.append(cluster)

    def hit(self, dm, time, width, snr, sweep):
        self.hits += 1

        # Take out the span hits before every other step, keeping their runs. Past the absorbing blocks only
        # trials with a short sweep have them.
        if (self.absorbing or (self.span_end is not None and sweep < SPAN_SWEEP)) \
                and time - sweep - width + 1 <= self.span_end:
            self.span_hits += 1
            self.tracker.follow(dm, time, width, span=True)
            return
        event = self.tracker.follow(dm, time, width)
        for cluster in self.open:
            if cluster is not None and cluster.covers(dm, time, width, sweep, self.delta_dm, self.delta_t):
                if event and not cluster.carried:
                    self.events += 1
                cluster.add(dm, time, width, snr, sweep)
                return
        if any(entry.covers(dm, time, width, sweep, self.delta_dm, self.delta_t) for entry in self.short_list):
            self.absorbed += 1
            return
        self.events += 1
        free = [k for k in range(SLOTS) if self.open[k] is None and self.parked[k] is None]
        if free:
            self.open[free[0]] = Cluster(dm, time, width, snr, sweep)
        else:
            self.overflow = True

    def dm_end(self, dm):
        for k in range(SLOTS):
            if self.open[k] is not None and dm > self.open[k].dm_high + self.delta_dm:
                self.close(k)

    def block_end(self):
        for k in range(SLOTS):
            if self.open[k] is not None:
                self.close(k)
        storm = self.events > self.storm_limit
        vetoed = storm or self.overflow
        if vetoed:
            self.records.append(Veto(self.block, storm, self.overflow, self.hits))
        else:
            self.records.extend(self.queue)

        # Count down the absorbing blocks, and start them again at a storm veto
        if self.span_blocks > 0:
            self.span_blocks -= 1
        if storm:
            self.span_end = self.block + BLOCK - 1
            self.span_blocks = SPAN_BLOCKS

        # Next short list: queued clusters, entries that reach on, and the clusters a vetoed block would carry
        kept = [c for c in self.short_list
                if not c.from_veto and c.reach(self.delta_t) >= self.block + BLOCK]
        for cluster in self.queue_listed:
            cluster.from_veto = vetoed
        listed = self.queue_listed + kept
        if vetoed:
            for k in range(SLOTS):
                if self.parked[k] is not None:
                    self.parked[k].from_veto = True
                    listed.append(self.parked[k])
                    self.parked[k] = None
        self.short_list = listed[:SHORT_LIST_MAX]


def replay(path, delta_dm, delta_t, storm_limit):
    """Follow one hit stream without flushes and return its records in release order."""
    state = Replay(delta_dm, delta_t, storm_limit)
    with open(path) as handle:
        for line in handle:
            kind, index, dm, sweep, offset, code, snr, _ = map(int, line.split())
            if index != state.block:
                state.start_block(index)
            if kind == 0:
                state.hit(dm, index + offset, 1 << code, snr, sweep)
            elif kind == 1:
                state.dm_end(dm)
            else:
                state.block_end()
    return state


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("hits", help="hit log written by the top-level testbench with +hit_log")
    parser.add_argument("--delta-dm", type=int, default=8)
    parser.add_argument("--delta-t", type=int, default=16)
    parser.add_argument("--storm-limit", type=int, default=16)
    args = parser.parse_args()

    state = replay(args.hits, args.delta_dm, args.delta_t, args.storm_limit)
    vetoes = 0
    for record in state.records:
        if isinstance(record, Veto):
            vetoes += 1
            print(f"veto block {record.block} storm {int(record.storm)} overflow {int(record.overflow)} "
                  f"hits {record.hits}", flush=True)
            continue
        dm, time, width, snr, _ = record.peak
        print(f"record peak {time} dm {dm} width {width} snr {snr / 256:.2f} hits {record.count} "
              f"dm {record.dm_low} to {record.dm_high} time {record.time_low - time} to "
              f"{record.time_high - time} carried {int(record.carried)}", flush=True)
    print(f"cluster_replay: {len(state.records)} records, {vetoes} vetoes, {state.absorbed} hits absorbed, "
          f"{state.span_hits} span hits", flush=True)


if __name__ == "__main__":
    main()
