#!/usr/bin/env python3
"""Vectors for the ECC counter bench, with expected counts from the register rules."""

import argparse
import os
import random
import re

REPO = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))


def package_width(name):
    """A width of cnk_pkg, so that the vectors pack like the bench's inputs."""
    with open(os.path.join(REPO, "rtl", "common", "cnk_pkg.sv"), encoding="utf-8") as handle:
        match = re.search(rf"localparam int unsigned {name} = (\d+);", handle.read())
    if not match:
        raise SystemExit(f"gen_safe: {name} not found in cnk_pkg")
    return int(match.group(1))


# Sources with 16-bit saturating counters, and event counts per source and
# cycle up to what the event field of the counter inputs holds
SOURCES = package_width("ECC_SOURCES")
COUNT_MAX = (1 << 16) - 1
EVENT_W = package_width("ECC_EVT_W")
EVENT_MAX = (1 << EVENT_W) - 1


class Counters:
    """ECC_CORR_s and ECC_UNCORR_s as the register map defines them."""

    def __init__(self):
        self.corr = [0] * SOURCES
        self.uncorr = [0] * SOURCES

    def step(self, clear, corr, uncorr):
        # A clear and new events in one cycle leave only this cycle's events
        for source in range(SOURCES):
            base_corr = 0 if clear else self.corr[source]
            base_uncorr = 0 if clear else self.uncorr[source]
            self.corr[source] = min(COUNT_MAX, base_corr + corr[source])
            self.uncorr[source] = min(COUNT_MAX, base_uncorr + uncorr[source])
        return any(corr) or any(uncorr)


def many():
    """Event count that is above 7 most of the time."""
    return random.choice([0, 1, 7, 8, 9, 15, 16, 23, 30, 31, EVENT_MAX - 1, EVENT_MAX,
                          random.randint(8, EVENT_MAX)])


def burst_case(cycles):
    steps = []
    for cycle in range(cycles):
        if cycle % 97 == 0:
            corr = [EVENT_MAX] * SOURCES
            uncorr = [EVENT_MAX] * SOURCES
        else:
            corr = [many() if random.random() < 0.6 else 0 for _ in range(SOURCES)]
            uncorr = [many() if random.random() < 0.3 else 0 for _ in range(SOURCES)]
        clear = random.random() < 0.01
        steps.append((clear, corr, uncorr))
    return steps


def across(pattern):
    """A per-source pattern repeated over every source."""
    return [pattern[source % len(pattern)] for source in range(SOURCES)]


def saturate_case():
    steps = []
    quiet = [0] * SOURCES
    full = [EVENT_MAX] * SOURCES

    # Corrected counts up to 65,534 on every source, then over the top one by
    # one and in bursts on the saturated counters
    below = COUNT_MAX - 1
    for _ in range(below // EVENT_MAX):
        steps.append((False, full, quiet))
    steps.append((False, [below % EVENT_MAX] * SOURCES, quiet))
    steps.append((False, [1] * SOURCES, quiet))
    steps.append((False, [1] * SOURCES, quiet))
    for _ in range(40):
        steps.append((False, [random.randint(8, EVENT_MAX) for _ in range(SOURCES)], quiet))
    steps.append((False, across([0, 0, EVENT_MAX, 0, 0, 1]), quiet))
    steps.append((False, quiet, quiet))

    # Clear with events in the same cycle, then a clear alone
    steps.append((True, across([9, 0, 31, 8, 17, 1]), across([0, 12, 0, 31, 0, 2])))
    for _ in range(20):
        steps.append((False, [random.randint(0, EVENT_MAX) for _ in range(SOURCES)], quiet))
    steps.append((True, quiet, quiet))
    steps.append((False, quiet, quiet))

    # Uncorrectable counts through 65,534 to saturation, with corrected events
    # on the side
    for _ in range(COUNT_MAX // EVENT_MAX + 3):
        steps.append((False, [random.choice([0, 8, 31]) for _ in range(SOURCES)], full))
    for _ in range(10):
        steps.append((False, quiet, [random.randint(8, EVENT_MAX) for _ in range(SOURCES)]))
    steps.append((True, quiet, full))
    steps.append((False, quiet, quiet))
    return steps


def single_case():
    """Each source alone in turn, the last one (the record buffers) included,
    so an event never lands on a neighbour's counter."""
    steps = []
    quiet = [0] * SOURCES
    for source in range(SOURCES):
        for count in (1, 7, EVENT_MAX):
            corr = list(quiet)
            corr[source] = count
            steps.append((False, corr, quiet))
            uncorr = list(quiet)
            uncorr[source] = count
            steps.append((False, quiet, uncorr))
        steps.append((False, quiet, quiet))
    steps.append((True, quiet, quiet))
    last = SOURCES - 1
    for _ in range(COUNT_MAX // EVENT_MAX + 2):
        corr = list(quiet)
        corr[last] = EVENT_MAX
        steps.append((False, corr, corr))
    steps.append((False, quiet, quiet))
    return steps


def field(values, width):
    word = 0
    for index, value in enumerate(values):
        word |= value << (width * index)
    return word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", choices=["burst", "saturate", "single"], required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=3000)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    random.seed(args.seed)

    if args.case == "burst":
        steps = burst_case(args.cycles)
    elif args.case == "single":
        steps = single_case()
    else:
        steps = saturate_case()
    # Quiet cycles at the end so the last event flag is checked
    steps.append((False, [0] * SOURCES, [0] * SOURCES))

    counters = Counters()
    on_saturated = 0
    above_seven = 0
    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "stimulus.hex"), "w", encoding="utf-8") as stimulus, \
            open(os.path.join(args.out, "expect.hex"), "w", encoding="utf-8") as expect:
        for clear, corr, uncorr in steps:
            before = counters.corr + counters.uncorr
            on_saturated += sum(count == COUNT_MAX and events > 0 and not clear
                                for count, events in zip(before, corr + uncorr))
            above_seven += any(events > 7 for events in corr + uncorr)
            event = counters.step(clear, corr, uncorr)
            word = field(corr, EVENT_W) | field(uncorr, EVENT_W) << (EVENT_W * SOURCES) | \
                int(clear) << (2 * EVENT_W * SOURCES)
            stimulus.write(f"{word:016x}\n")
            counts = field(counters.corr, 16) | field(counters.uncorr, 16) << (16 * SOURCES) | \
                int(event) << (32 * SOURCES)
            expect.write(f"{counts:049x}\n")
    with open(os.path.join(args.out, "config.txt"), "w", encoding="utf-8") as config:
        config.write(f"{len(steps)}\n")
    print(f"{args.case}: {len(steps)} cycles, {above_seven} with more than 7 events of one "
          f"source, {on_saturated} events on saturated counters")


if __name__ == "__main__":
    main()
