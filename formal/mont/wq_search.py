#!/usr/bin/env python3
# =============================================================================
# wq_search.py : search of the write queue stream model
# =============================================================================
"""Beam search for the largest occupancy of the result writer's queue under
the stream model of fv_mont_wq.sv. Every cycle each kept state is expanded by
the choices that the model allows, with segment starts and new registers
placed in banks next to the queued words and the write heads, and the states
of highest occupancy are kept. A result is a reachable occupancy of the
model, never a bound."""

import argparse
import random

BANKS = 32
SEG_MIN = 5
STAY_MAX = 6
PRE_STAYS = (0, 1, STAY_MAX)
RUN_MIN = 4
QUEUE_DEPTH = 8


# -----------------------------------------------------------------------------
# State
# -----------------------------------------------------------------------------
# A state is a tuple (phase, pairs, lanes, queue, yielded, since). Each pair
# is (bank 0, bank 1, moved, stays, age, off). lanes is (bank 0, bank 1,
# run, last, start, two). queue holds the banks of the queued words, oldest
# first. since counts the cycles from the last digit segment start.
def canonical(state):
    phase, pairs, lanes, queue, yielded, since = state
    base = lanes[0]

    def shift(bank):
        return (bank - base) % BANKS

    pairs = tuple((shift(p[0]), shift(p[1])) + p[2:] for p in pairs)
    lanes = (0, shift(lanes[1])) + lanes[2:]
    return (phase, pairs, lanes, tuple(shift(b) for b in queue), yielded, since)


def jump_legal(pairs, pair, since, args):
    _, _, moved, stays, age, off = pairs[pair]
    if age < SEG_MIN + stays:
        return False
    if pair == 1:
        if args.free_digits:
            return True
        return pairs[0][2] and age >= SEG_MIN + pairs[0][3]
    return off and since in (1, 3)


def successors(state, rng, args):
    phase, pairs, lanes, queue, yielded, since = state
    pair = phase
    bank0, bank1, moved, stays, age, off = pairs[pair]

    targets = {rng.randrange(BANKS)}
    for bank in queue:
        targets.update((bank, (bank - 1) % BANKS))
    for bank in lanes[:2]:
        targets.update(((bank + 1) % BANKS, (bank + 2) % BANKS))
    targets = sorted(targets)

    # Read pair moves
    moves = []
    fixed = pair == 0 and not moved and stays not in PRE_STAYS and not args.any_pre
    if not fixed:
        moves.append(("step", (bank0 + 1) % BANKS, (bank1 + 1) % BANKS))
    if pair == 0 and not moved and stays < STAY_MAX:
        moves.append(("stay", bank0, bank1))
    if jump_legal(pairs, pair, since, args):
        moves += [("jump", a, b) for a in targets for b in targets if a != b]

    # Result words
    lane_bank0, lane_bank1, run, last, start, two = lanes
    words = []
    if last and two:
        if start:
            words += [("lane1", b) for b in targets if args.same_bank or b != lane_bank0]
        else:
            words.append(("lane1", (lane_bank1 + 1) % BANKS))
    else:
        words.append(None)
        if not last:
            words.append(("lane0", (lane_bank0 + 1) % BANKS))
            if run >= RUN_MIN:
                words += [("start", b, t) for b in targets for t in (False, True)]

    result = []
    for kind, new0, new1 in moves:
        if kind == "jump":
            moved_n, stays_n, age_n = False, 0, 1
        else:
            moved_n = moved or kind == "step"
            stays_n = stays + (kind == "stay")
            age_n = min(age + 1, SEG_MIN + STAY_MAX)
        since_n = 1 if (kind == "jump" and pair == 1) else min(since + 1, 4)
        for on in range(4):
            reads = {b for lane, b in enumerate((new0, new1)) if on >> lane & 1}
            pairs_n = list(pairs)
            pairs_n[pair] = (new0, new1, moved_n, stays_n, age_n, on == 0)
            pairs_n = tuple(pairs_n)
            for yield_now in (False, True) if (len(queue) == 1 and not yielded) else (False,):
                kept = list(queue)
                if not yield_now:
                    for index, bank in enumerate(kept):
                        if bank not in reads:
                            del kept[index]
                            break
                for word in words:
                    queue_n = list(kept)
                    if word is None:
                        lanes_n = (lane_bank0, lane_bank1, run, False, start, two)
                    elif word[0] == "lane1":
                        queue_n.append(word[1])
                        lanes_n = (lane_bank0, word[1], run, False, start, two)
                    elif word[0] == "lane0":
                        queue_n.append(word[1])
                        lanes_n = (word[1], lane_bank1, min(run + 1, RUN_MIN), True, False, two)
                    else:
                        queue_n.append(word[1])
                        lanes_n = (word[1], lane_bank1, 1, True, True, word[2])
                    step = (kind, new0, new1, on, queue[0] if yield_now else None, word)
                    result.append(((1 - phase, pairs_n, lanes_n, tuple(queue_n), yield_now,
                                    since_n), step))
    return result


# -----------------------------------------------------------------------------
# Search
# -----------------------------------------------------------------------------
def show(trace):
    for cycle, (kind, new0, new1, on, yield_bank, word) in enumerate(trace):
        phase = "thread's" if cycle % 2 == 0 else "other"
        reads = [b for lane, b in enumerate((new0, new1)) if on >> lane & 1]
        text = f"{cycle:3d} {phase:8s} {kind:4s} reads {reads}"
        if word is not None:
            text += f" word {word[0]} bank {word[1]}"
        if yield_bank is not None:
            text += f" yields bank {yield_bank}"
        print(text)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--beam", type=int, default=3000)
    parser.add_argument("--cycles", type=int, default=50)
    parser.add_argument("--free-digits", action="store_true",
                        help="digit segments not tied to their B segment")
    parser.add_argument("--same-bank", action="store_true",
                        help="registers of both lanes may start in one bank")
    parser.add_argument("--any-pre", action="store_true",
                        help="any count of pre-cells up to six")
    parser.add_argument("--show", action="store_true")
    args = parser.parse_args()
    rng = random.Random(args.seed)

    beam = []
    for _ in range(200):
        pairs = tuple((rng.randrange(BANKS), rng.randrange(BANKS), False, 0,
                       SEG_MIN + STAY_MAX, True) for _ in range(2))
        lanes = (rng.randrange(BANKS), rng.randrange(BANKS), 0, False, False, False)
        beam.append(((0, pairs, lanes, (), False, 4), []))

    best, best_trace = 0, []
    for cycle in range(args.cycles):
        found = {}
        for state, trace in beam:
            for new, step in successors(state, rng, args):
                key = canonical(new)
                if key not in found:
                    found[key] = (new, trace + [step])
        ranked = list(found.values())
        rng.shuffle(ranked)
        ranked.sort(key=lambda item: -len(item[0][3]))
        beam = ranked[:args.beam]
        top = len(beam[0][0][3])
        if top > best:
            best, best_trace = top, beam[0][1]
            print(f"cycle {cycle}: {top} words", flush=True)
        if top > QUEUE_DEPTH:
            break
    print(f"largest occupancy {best}")
    if args.show:
        show(best_trace)


if __name__ == "__main__":
    main()
