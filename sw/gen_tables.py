#!/usr/bin/env python3
"""Default delay and threshold tables for Chilwa-SPS."""

import argparse
import sys
from pathlib import Path

# Dispersion constant in s MHz^2 per pc cm^-3
K_DM = 4.148808e3
SAMPLE_TIME = 131.072e-6
F_LOW_MHZ = 1200.0
F_HIGH_MHZ = 1500.0

# Table entries count DM in units of 1/16 pc cm^-3
DM_SCALE = 16
FRAC_BITS = 16
FINE_PER_COARSE = 16
SUBBAND_CHANNELS = 32
ENTRY_MAX = 0xFFFF

# Limits of the delay tables (Interface specification, Delay tables)
DELAY1_MAX = 511
DELAY2_MAX = 7936
SPREAD_MAX = 128
SWEEP_MAX = 8191

# Threshold per width code, unsigned Q8.8
THRESHOLD_SIGMA = 6.0
NUM_WIDTHS = 7

TBL_CHMASK = 0
TBL_K1 = 1
TBL_K2 = 2
TBL_DMC = 3
TBL_DMF = 4
TBL_THRESH = 5

# Tier k has D = 2^k, half the coarse DMs and TBL_SEL.TIER in bits 5:4
TIERS = (1, 2, 3)
TIER_SHIFT = 4

# The reduced grid is bounded by the group spread of its wider subbands
SIZES = {
    "full": {"channels": 1024, "coarse": 64, "dm_max": 1000.0},
    "reduced": {"channels": 256, "coarse": 8, "dm_max": 128.0},
}


def channel_freq(channel, num_channels):
    width = (F_HIGH_MHZ - F_LOW_MHZ) / num_channels
    return F_LOW_MHZ + (channel + 0.5) * width


def delay_per_unit(f_low, f_high):
    """Samples of delay per DM table unit between two frequencies."""
    return K_DM * (f_low**-2 - f_high**-2) / SAMPLE_TIME / DM_SCALE


def product(dm_entry, factor):
    return (dm_entry * factor + (1 << (FRAC_BITS - 1))) >> FRAC_BITS


def build(num_channels, num_coarse, dm_max):
    num_subbands = num_channels // SUBBAND_CHANNELS
    num_dms = num_coarse * FINE_PER_COARSE
    freq = [channel_freq(c, num_channels) for c in range(num_channels)]

    # Factors relative to the subband's lowest channel and to subband 0
    k1 = []
    for c in range(num_channels):
        base = (c // SUBBAND_CHANNELS) * SUBBAND_CHANNELS
        k1.append(round((1 << FRAC_BITS) * delay_per_unit(freq[base], freq[c])))
    k2 = [round((1 << FRAC_BITS) * delay_per_unit(freq[0], freq[s * SUBBAND_CHANNELS]))
          for s in range(num_subbands)]

    # Fine DMs on a linear grid, coarse DMs at the centre of each group
    step = dm_max / (num_dms - 1)
    dmf = [round(DM_SCALE * step * d) for d in range(num_dms)]
    dmc = [round(DM_SCALE * step * (FINE_PER_COARSE * d + (FINE_PER_COARSE - 1) / 2))
           for d in range(num_coarse)]

    thresh = [round(THRESHOLD_SIGMA * 256)] * NUM_WIDTHS
    chmask = [0] * num_channels
    return {TBL_CHMASK: chmask, TBL_K1: k1, TBL_K2: k2, TBL_DMC: dmc, TBL_DMF: dmf,
            TBL_THRESH: thresh}


def check(tables, num_channels, num_coarse):
    """Return the list of broken limits, empty when every limit holds."""
    errors = []
    num_subbands = num_channels // SUBBAND_CHANNELS
    k1 = tables[TBL_K1]
    k2 = tables[TBL_K2]
    dmc = tables[TBL_DMC]
    dmf = tables[TBL_DMF]

    for table_id, entries in tables.items():
        for entry, value in enumerate(entries):
            if not 0 <= value <= ENTRY_MAX:
                errors.append(f"table {table_id} entry {entry} = {value} is not 16 bits")

    for s in range(num_subbands):
        if k1[s * SUBBAND_CHANNELS] != 0:
            errors.append(f"K1 of the lowest channel of subband {s} is not 0")
    if k2[0] != 0:
        errors.append("K2 of subband 0 is not 0")
    if any(b < a for a, b in zip(dmf, dmf[1:])):
        errors.append("DMF is not ascending")

    delta1 = max(product(dmc[d], k1[c]) for d in range(num_coarse) for c in range(num_channels))
    if delta1 > DELAY1_MAX:
        errors.append(f"delta1 reaches {delta1}, above {DELAY1_MAX}")

    top_max = 0
    spread_max = 0
    for s in range(num_subbands):
        for d in range(num_coarse):
            group = [product(dmf[FINE_PER_COARSE * d + j], k2[s]) for j in range(FINE_PER_COARSE)]
            top_max = max(top_max, max(group))
            spread_max = max(spread_max, group[-1] - min(group))
    if top_max > DELAY2_MAX:
        errors.append(f"stage-2 delay reaches {top_max}, above {DELAY2_MAX}")
    if spread_max > SPREAD_MAX:
        errors.append(f"group spread reaches {spread_max}, above {SPREAD_MAX}")
    return errors, delta1, top_max, spread_max


def build_tier(tables, num_coarse, dm_max, tier):
    """DMC, DMF and thresholds of one tier, in tier samples, for DM dm_max 2^(k-1) to dm_max 2^k."""
    factor = 1 << tier
    tier_coarse = num_coarse // 2
    tier_dms = tier_coarse * FINE_PER_COARSE
    dm_low = dm_max * factor / 2
    step = (dm_max * factor - dm_low) / (tier_dms - 1)

    # Entries count DM / D, because the delays count tier samples
    dmf = [round(DM_SCALE * (dm_low + step * d) / factor) for d in range(tier_dms)]
    dmc = [round(DM_SCALE * (dm_low + step * (FINE_PER_COARSE * d + (FINE_PER_COARSE - 1) / 2))
                 / factor) for d in range(tier_coarse)]
    thresh = [round(THRESHOLD_SIGMA * 256)] * NUM_WIDTHS
    return {TBL_DMC: dmc, TBL_DMF: dmf, TBL_THRESH: thresh}


def check_tier(base, tier_tables, num_channels, num_coarse):
    """Limits of one tier in tier samples for every channel; empty list when all hold."""
    errors = []
    num_subbands = num_channels // SUBBAND_CHANNELS
    tier_coarse = num_coarse // 2
    k1 = base[TBL_K1]
    k2 = base[TBL_K2]
    dmc = tier_tables[TBL_DMC]
    dmf = tier_tables[TBL_DMF]

    for table_id, entries in tier_tables.items():
        for entry, value in enumerate(entries):
            if not 0 <= value <= ENTRY_MAX:
                errors.append(f"table {table_id} entry {entry} = {value} is not 16 bits")
    if any(b < a for a, b in zip(dmf, dmf[1:])):
        errors.append("DMF is not ascending")

    delta1_max = 0
    sweep_max = 0
    spread_max = 0
    for d in range(tier_coarse):
        for s in range(num_subbands):
            channels = range(s * SUBBAND_CHANNELS, (s + 1) * SUBBAND_CHANNELS)

            # Stage-1 delay of every channel of the subband
            delta1 = [product(dmc[d], k1[c]) for c in channels]
            worst = max(delta1)
            if worst > DELAY1_MAX:
                errors.append(f"coarse DM {d} subband {s}: delta1 reaches {worst}, "
                              f"above {DELAY1_MAX}")
            delta1_max = max(delta1_max, worst)

            # Stage-2 delays of the group as the specification forms them
            raw = [product(dmf[FINE_PER_COARSE * d + j], k2[s]) for j in range(FINE_PER_COARSE)]
            top = raw[-1]
            if top > DELAY2_MAX:
                errors.append(f"coarse DM {d} subband {s}: stage-2 delay reaches {top}, "
                              f"above {DELAY2_MAX}")
            spread = top - min(raw)
            if spread > SPREAD_MAX:
                errors.append(f"coarse DM {d} subband {s}: group spread {spread}, "
                              f"above {SPREAD_MAX}")
            spread_max = max(spread_max, spread)

            # Whole sweep of the subband's worst channel in each trial
            for j, value in enumerate(raw):
                delta2 = min(top, max(top - SPREAD_MAX, value))
                if worst + delta2 > SWEEP_MAX:
                    errors.append(f"trial {FINE_PER_COARSE * d + j} subband {s}: "
                                  f"delta1 + delta2 reaches {worst + delta2}, above {SWEEP_MAX}")
                sweep_max = max(sweep_max, worst + delta2)
    return errors, delta1_max, sweep_max, spread_max


def write_tiers(path, tiers, size_name, dm_max):
    with open(path, "w", encoding="ascii") as out:
        out.write(f"# Generated by sw/gen_tables.py ({size_name} size tiers, DM {dm_max:g} to "
                  f"{dm_max * (1 << TIERS[-1]):g}); do not edit\n")
        out.write("# The first column is TBL_SEL: the table in bits 2:0 and the tier in bits 5:4\n")
        for tier in TIERS:
            for table_id in sorted(tiers[tier]):
                select = (tier << TIER_SHIFT) | table_id
                for entry, value in enumerate(tiers[tier][table_id]):
                    out.write(f"{select} {entry} {value:04x}\n")


def write(path, tables, size_name, dm_max):
    with open(path, "w", encoding="ascii") as out:
        out.write(f"# Generated by sw/gen_tables.py ({size_name} size, DM 0 to {dm_max:g}); "
                  "do not edit\n")
        for table_id in sorted(tables):
            for entry, value in enumerate(tables[table_id]):
                out.write(f"{table_id} {entry} {value:04x}\n")


def main():
    root = Path(__file__).resolve().parent.parent
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out-dir", type=Path, default=root / "dv" / "tests" / "cases",
                        help="folder for the base and tier table files")
    args = parser.parse_args()

    failed = False
    for size_name, size in SIZES.items():
        tables = build(size["channels"], size["coarse"], size["dm_max"])
        errors, delta1, top, spread = check(tables, size["channels"], size["coarse"])
        print(f"{size_name}: {size['channels']} channels, {size['coarse']} coarse DMs, "
              f"DM 0 to {size['dm_max']:g}: delta1 max {delta1}, stage-2 max {top}, "
              f"spread max {spread}")
        for error in errors:
            print(f"{size_name}: limit broken: {error}")
        if errors:
            failed = True
            continue
        path = args.out_dir / f"tables_{size_name}.txt"
        write(path, tables, size_name, size["dm_max"])
        count = sum(len(entries) for entries in tables.values())
        print(f"{size_name}: wrote {count} entries to {path}")

        # Tier tables on the base K1 and K2
        tiers = {}
        for tier in TIERS:
            tiers[tier] = build_tier(tables, size["coarse"], size["dm_max"], tier)
            errors, delta1, sweep, spread = check_tier(tables, tiers[tier], size["channels"],
                                                       size["coarse"])
            dmf = tiers[tier][TBL_DMF]
            print(f"{size_name}: tier {tier}: DM {dmf[0] * (1 << tier) / DM_SCALE:g} to "
                  f"{dmf[-1] * (1 << tier) / DM_SCALE:g}: delta1 max {delta1}, "
                  f"delta1 + delta2 max {sweep}, spread max {spread} tier samples")
            for error in errors[:20]:
                print(f"{size_name}: tier {tier}: limit broken: {error}")
            if len(errors) > 20:
                print(f"{size_name}: tier {tier}: {len(errors) - 20} more limits broken")
            if errors:
                failed = True
        if failed:
            continue
        path = args.out_dir / f"tables_tiers_{size_name}.txt"
        write_tiers(path, tiers, size_name, size["dm_max"])
        count = sum(len(entries) for tier in tiers.values() for entries in tier.values())
        print(f"{size_name}: wrote {count} tier entries to {path}")
    if failed:
        print("gen_tables: FAILED, a limit is broken and its files were not written")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
