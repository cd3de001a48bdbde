#!/usr/bin/env python3
# =============================================================================
# wq_model.py : cycle model of the result writer's write queue
# =============================================================================
"""Streams of independent two-lane MM trains at s = 4, as group_lane_stream of
gen_vectors.py issues them, with random start banks. The reads of row 0, the
result words of the last row and the requests of a busy ALU lane are placed on
the cycles given in the Montgomery Array document (sections Row schedule,
Chained trains and Feeder, modulus buffer and results). The queue is run
with the head-of-line writer of the previous release and with the writer that
takes the oldest word whose bank is free. The largest occupancy of each
placement is reported, and the writes that reach a register before a lower
word of it."""

import argparse
import random

BANKS = 32
# The array bench allocates over sixteen banks and draws its placements here
BENCH_BANKS = 16
WORDS = 4
ROWS = WORDS + 3
PRE = 1
ITEMS = PRE + WORDS + 4
SPACING = 2
B_WORDS = WORDS + 3
LANE_PORTS = 6


def placement(rng, count, length, banks=BENCH_BANKS):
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


def timeline(trains, count, banks):
    """Reads and queue pushes per cycle of thread 0 (slot k is cycles 2k and
    2k + 1). Operation m runs on lane m % 2 as item block m // 2."""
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


def run(reads, pushes, policy, lane_rng, lane_busy, banks, yield_max=1, depth_limit=64):
    queue = []
    yield_r = False
    peak = 0
    written = []
    end = max(pushes) + 400
    for cycle in range(end):
        busy = set(reads.get(cycle, []))
        lane = set()
        if lane_busy:
            for _ in range(LANE_PORTS):
                if lane_rng.random() < lane_busy:
                    lane.add(lane_rng.randrange(banks))
        pick = None
        yield_now = False
        if queue:
            head_bank = queue[0][2]
            yield_now = head_bank in lane and not yield_r and len(queue) <= yield_max
            if policy == "head":
                if head_bank not in busy and not yield_now:
                    pick = 0
            else:
                for index, entry in enumerate(queue):
                    if entry[2] not in busy and not (index == 0 and yield_now):
                        pick = index
                        break
        yield_r = yield_now and bool(queue)
        if pick is not None:
            written.append((cycle,) + queue.pop(pick))
        for entry in pushes.get(cycle, []):
            queue.append(entry)
        assert len(pushes.get(cycle, [])) <= 1
        peak = max(peak, len(queue))
        if peak > depth_limit:
            break
    return peak, written


def out_of_order(written):
    """Writes that reach a register before a lower word of it, each with the
    word that the register still waits for."""
    found = []
    done = {}
    for cycle, register, word, bank in written:
        if word != done.get(register, 0):
            found.append((cycle, register, word, bank, done.get(register, 0)))
        done[register] = max(done.get(register, 0), word + 1)
    return found


def lanes_meet(trains):
    """True where the two lanes of an operation pair write registers of one
    start bank, which the assembler refuses."""
    return any(ops[m][2] == ops[m + 1][2] for ops in trains for m in range(0, len(ops), 2))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=5)
    parser.add_argument("--placements", type=int, default=2000)
    parser.add_argument("--count", type=int, default=2, choices=(2, 4))
    parser.add_argument("--length", type=int, default=12)
    parser.add_argument("--lane", type=float, default=0.5,
                        help="chance of each ALU lane request per cycle")
    parser.add_argument("--yield-max", type=int, default=1,
                        help="largest occupancy at which the head yields to the lane")
    parser.add_argument("--depth", type=int, default=8)
    parser.add_argument("--banks", type=int, default=BANKS)
    parser.add_argument("--show", type=int, default=0,
                        help="print this many overflowing placements")
    parser.add_argument("--apart", action="store_true",
                        help="skip placements whose lanes write registers of one start bank")
    parser.add_argument("--show-order", action="store_true",
                        help="print the first write out of register order")
    args = parser.parse_args()
    rng = random.Random(args.seed)
    over = {"head": 0, "oldest": 0}
    peaks = {"head": 0, "oldest": 0}
    disorder = {"head": 0, "oldest": 0}
    shown = 0
    order_shown = False
    taken = 0
    for index in range(args.placements):
        trains = placement(rng, args.count, args.length, args.banks)
        reads, pushes = timeline(trains, args.count, args.banks)
        lane_seed = rng.randrange(1 << 30)
        if args.apart and lanes_meet(trains):
            continue
        taken += 1
        for policy in over:
            peak, written = run(reads, pushes, policy, random.Random(lane_seed), args.lane,
                                args.banks, args.yield_max)
            peaks[policy] = max(peaks[policy], peak)
            found = out_of_order(written)
            if found:
                disorder[policy] += 1
            if found and policy == "oldest" and args.show_order and not order_shown:
                order_shown = True
                cycle, register, word, bank, waiting = found[0]
                print(f"placement {index}: cycle {cycle} writes word {word} (bank {bank}) of "
                      f"train {register[0]} operation {register[1]} before word {waiting}")
                for near in range(cycle - 3, cycle + 2):
                    print(f"  cycle {near}: reads {reads.get(near, [])}, "
                          f"arrives {pushes.get(near, [])}")
            if peak > args.depth:
                over[policy] += 1
                if policy == "head" and shown < args.show:
                    shown += 1
                    print(f"placement {index} lane seed {lane_seed} peak {peak}: {trains}")
    for policy in over:
        print(f"{policy:7s} over {args.depth}: {over[policy]} of {taken}, "
              f"largest occupancy {peaks[policy]}, "
              f"out of register order in {disorder[policy]}")


if __name__ == "__main__":
    main()
