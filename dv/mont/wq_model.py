#!/usr/bin/env python3
# =============================================================================
# wq_model.py : cycle model of the result writer's write queue
# =============================================================================
"""Streams of independent two-lane MM trains at s = 4, as group_lane_stream of
gen_vectors.py issues them, with random start banks. The reads of row 0, the
result words of the last row and the requests of a busy ALU lane are placed on
the cycles given in the Montgomery Array document (sections Row schedule,
Chained trains and Feeder, modulus buffer and results). The queue is run with
three writers side by side, and the largest occupancy of each placement is
reported:

  head      writes only its oldest word (release 1.0)
  oldest    writes the oldest word whose bank is free
  register  writes the oldest word whose bank is free and behind which no
            older word of its own register waits (this release)"""

import argparse
import random

BANKS = 32
WORDS = 4
ROWS = WORDS + 3
PRE = 1
ITEMS = PRE + WORDS + 4
SPACING = 2
B_WORDS = WORDS + 3
LANE_PORTS = 6
POLICIES = ("head", "oldest", "register")


def placement(rng, count, length, banks=BANKS):
    """Start banks of A, B and D of every operation of every train. The B and
    A registers of operations 2k and 2k + 1 start in different banks, as the
    assembler and the bench's allocator require. D is free."""
    trains = []
    for _ in range(length):
        ops = []
        for pair in range(count // 2):
            a = rng.sample(range(banks), 2)
            b = rng.sample(range(banks), 2)
            for lane in range(2):
                ops.append((a[lane], b[lane], rng.randrange(banks)))
        trains.append(ops)
    return trains


def pass_placement(rng, banks=BANKS):
    """A two-lane train whose D registers start in banks 0 and banks / 2,
    followed by three two-lane trains whose lanes read banks / 2 apart. The
    first train's words meet the reads of the third and fourth."""
    half = banks // 2
    a, b = rng.randrange(2, half - 2), rng.randrange(2, half - 2)
    trains = [[(a, b, 0), (a + half, b + half, half)]]
    for _ in range(3):
        a, b = rng.randrange(banks), rng.randrange(banks)
        trains.append([(a, b, rng.randrange(banks)),
                       ((a + half) % banks, (b + half) % banks, rng.randrange(banks))])
    return trains


def timeline(trains, count, banks=BANKS):
    """Reads and queue pushes per cycle of thread 0 (slot k is cycles 2k and
    2k + 1). Operation m runs on lane m % 2 as item block m // 2. A pushed word
    carries its register (train, operation), its index and its bank."""
    reads = {}
    pushes = {}
    per_lane = count // 2
    start = 8
    for train, ops in enumerate(trains):
        for m, (a_bank, b_bank, d_bank) in enumerate(ops):
            lane, block = m % 2, m // 2
            for q in range(ITEMS):
                item = start + block * ITEMS + q
                cell = q - PRE
                if q < PRE or cell < B_WORDS:
                    word = 0 if q < PRE else cell
                    reads.setdefault(2 * (item - 2), []).append((b_bank + word) % banks)
                if q < ROWS:
                    reads.setdefault(2 * (item - 4) + 1, []).append((a_bank + q) % banks)
            last_row = start + (ROWS - 1) * SPACING
            for w in range(WORDS + 3):
                slot = last_row + block * ITEMS + w + 2 + 3
                cycle = 2 * slot + 3 + lane
                pushes.setdefault(cycle, []).append(((train, m), w, (d_bank + w) % banks))
        start += per_lane * ITEMS
    return reads, pushes


def pick_word(queue, busy, policy, yield_now):
    """Index of the word written this cycle, or None."""
    if policy == "head":
        if queue[0][2] not in busy and not yield_now:
            return 0
        return None
    waiting = set()
    for index, (register, _, bank) in enumerate(queue):
        blocked = bank in busy or (index == 0 and yield_now)
        if policy == "register" and register in waiting:
            blocked = True
        if not blocked:
            return index
        waiting.add(register)
    return None


def run(reads, pushes, policy, lane_rng, lane_busy, yield_max=1, depth_limit=64,
        banks=BANKS):
    queue = []
    yield_r = False
    peak = 0
    passes = 0
    written = []
    end = max(pushes) + 400
    for cycle in range(end):
        busy = set(reads.get(cycle, []))
        lane = set()
        if lane_busy:
            for _ in range(LANE_PORTS):
                if lane_rng.random() < lane_busy:
                    lane.add(lane_rng.randrange(banks))

        # One write, then the arrivals of the cycle
        pick = None
        yield_now = False
        if queue:
            yield_now = queue[0][2] in lane and not yield_r and len(queue) <= yield_max
            pick = pick_word(queue, busy, policy, yield_now)
        yield_r = yield_now and bool(queue)
        if pick is not None:
            passes += int(queue[pick][0] != queue[0][0])
            written.append(queue.pop(pick))
        for entry in pushes.get(cycle, []):
            queue.append(entry)
        assert len(pushes.get(cycle, [])) <= 1
        peak = max(peak, len(queue))
        if peak > depth_limit:
            break
    return peak, written, passes


def in_order(written):
    """True when every register's words were written low word first."""
    last = {}
    for register, word, _ in written:
        if word != last.get(register, -1) + 1:
            return False
        last[register] = word
    return True


def passing(rng, args):
    found = 0
    for index in range(args.placements):
        trains = pass_placement(rng, args.banks)
        reads, pushes = timeline(trains, 2, args.banks)
        _, written, _ = run(reads, pushes, "oldest", None, 0, banks=args.banks)
        first = [entry for entry in written if entry[0][0] == 0]
        if in_order(first):
            continue
        found += 1
        peak, _, passes = run(reads, pushes, "register", None, 0, banks=args.banks)
        order = " ".join(f"{register[1]}.{word}" for register, word, _ in first)
        print(f"placement {index}: register writer peak {peak} passes {passes}, "
              f"oldest-free order {order}: {trains}")
    print(f"{found} of {args.placements} placements written out of order by the oldest-free writer")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--banks", type=int, default=BANKS, choices=(16, 32))
    parser.add_argument("--placements", type=int, default=2000)
    parser.add_argument("--count", type=int, default=2, choices=(2, 4))
    parser.add_argument("--length", type=int, default=12)
    parser.add_argument("--lane", type=float, default=0.5,
                        help="chance of each ALU lane request per cycle")
    parser.add_argument("--yield-max", type=int, default=1,
                        help="largest occupancy at which the head yields to the lane")
    parser.add_argument("--depth", type=int, default=8)
    parser.add_argument("--show", type=int, default=0,
                        help="print this many overflowing placements of each writer")
    parser.add_argument("--passing", action="store_true",
                        help="draw pass_placement instead, and list those in which the "
                        "oldest-free writer writes a register of the first train out of order")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    if args.passing:
        passing(rng, args)
        return
    over = {policy: 0 for policy in POLICIES}
    peaks = {policy: 0 for policy in POLICIES}
    unordered = {policy: 0 for policy in POLICIES}
    shown = {policy: 0 for policy in POLICIES}
    for index in range(args.placements):
        trains = placement(rng, args.count, args.length, args.banks)
        reads, pushes = timeline(trains, args.count, args.banks)
        lane_seed = rng.randrange(1 << 30)
        for policy in POLICIES:
            peak, written, _ = run(reads, pushes, policy, random.Random(lane_seed), args.lane,
                                args.yield_max, banks=args.banks)
            peaks[policy] = max(peaks[policy], peak)
            unordered[policy] += int(not in_order(written))
            if peak > args.depth:
                over[policy] += 1
                if shown[policy] < args.show:
                    shown[policy] += 1
                    print(f"{policy} placement {index} lane seed {lane_seed} peak {peak}: {trains}")
    for policy in POLICIES:
        print(f"{policy:9s} over {args.depth}: {over[policy]} of {args.placements}, "
              f"largest occupancy {peaks[policy]}, "
              f"{unordered[policy]} with a register written out of order")


if __name__ == "__main__":
    main()
