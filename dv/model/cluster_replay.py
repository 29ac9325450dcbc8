#!/usr/bin/env python3
"""Cluster a logged hit stream by the sweep window and time range rule and print the records."""

import argparse

BLOCK = 256
SLOTS = 32
SHORT_LIST_MAX = 32
MAX_WIDTH = 64


class Cluster:
    def __init__(self, dm, time, width, snr, sweep):
        self.dm_low = self.dm_high = dm
        self.time_low = self.time_high = time
        self.count = 1
        self.peak = (dm, time, width, snr, sweep)
        self.sweep_high = sweep
        self.carried = False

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
        self.count += 1
        if snr > self.peak[3]:
            self.peak = (dm, time, width, snr, sweep)

    def reach(self, delta_t):
        return self.peak[1] + max(0, self.sweep_high - self.peak[4]) + delta_t + MAX_WIDTH


def replay(path, delta_dm, delta_t):
    """Follow one stream of unvetoed blocks, without restarts, and return its records in release order."""
    records = []
    open_slots = [None] * SLOTS
    parked = [None] * SLOTS
    short_list = []
    queued = []
    block = None
    absorbed = 0

    def close(slot):
        cluster = open_slots[slot]
        open_slots[slot] = None
        if cluster.peak[1] >= block and cluster.time_high + delta_t >= block + BLOCK:
            cluster.carried = True
            parked[slot] = cluster
        else:
            queued.append(cluster)

    with open(path) as handle:
        for line in handle:
            kind, index, dm, sweep, offset, code, snr, _ = map(int, line.split())

            # Reopen the carried clusters at each new block
            if index != block:
                block = index
                open_slots, parked = parked, [None] * SLOTS
                queued = []

            if kind == 0:
                time, width = index + offset, 1 << code
                joined = next((c for c in open_slots if c is not None
                               and c.covers(dm, time, width, sweep, delta_dm, delta_t)), None)
                if joined is not None:
                    joined.add(dm, time, width, snr, sweep)
                elif any(c.covers(dm, time, width, sweep, delta_dm, delta_t) for c in short_list):
                    absorbed += 1
                else:
                    free = [k for k in range(SLOTS) if open_slots[k] is None and parked[k] is None]
                    if not free:
                        raise SystemExit("cluster_replay: no free slot, the block would be vetoed")
                    open_slots[free[0]] = Cluster(dm, time, width, snr, sweep)
            elif kind == 1:
                for k in range(SLOTS):
                    if open_slots[k] is not None and dm > open_slots[k].dm_high + delta_dm:
                        close(k)
            else:
                for k in range(SLOTS):
                    if open_slots[k] is not None:
                        close(k)
                records.extend(queued)
                kept = [c for c in short_list if c.reach(delta_t) >= block + BLOCK]
                short_list = (queued + kept)[:SHORT_LIST_MAX]
    return records, absorbed


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("hits", help="hit log written by the top-level testbench with +hit_log")
    parser.add_argument("--delta-dm", type=int, default=8)
    parser.add_argument("--delta-t", type=int, default=16)
    args = parser.parse_args()

    records, absorbed = replay(args.hits, args.delta_dm, args.delta_t)
    for cluster in records:
        dm, time, width, snr, _ = cluster.peak
        print(f"record peak {time} dm {dm} width {width} snr {snr / 256:.2f} hits {cluster.count} "
              f"dm {cluster.dm_low} to {cluster.dm_high} time {cluster.time_low - time} to "
              f"{cluster.time_high - time} carried {int(cluster.carried)}", flush=True)
    print(f"cluster_replay: {len(records)} records, {absorbed} hits absorbed", flush=True)


if __name__ == "__main__":
    main()
