#!/usr/bin/env python3
# =============================================================================
# dup_arb_wait.py : longest issue wait of each duplicate-table requester
# =============================================================================
"""Exhaustive search of the issue arbiter of tm_dup_arb, cycle by cycle.

The requesters are free within the table's contract: a ring port raises its
next LOOKUP in the cycle of its previous fate at the earliest, and the fate
comes one cycle after the verdict at the earliest (DANP: no fate, the next
LOOKUP from the cycle after the verdict). MARKs, settlements of interlink
deferrals and the same-source relation of the two ring requests are free.
The search prints the longest wait from a watched request's arrival to its
grant, which the datasheet gives as the window of the order of judgement.
It also fails if a ring port could get a fate while its COMMIT is queued.

Run with: python3 dv/formal/dup_arb_wait.py [ring|danp|interlink]
"""

import itertools
import sys

A, B, SIDE = 0, 1, 2
IL_DEFER = 4
URGENT_WAIT = 6
VERDICT = 4
FATE_AFTER = VERDICT + 1
AGE_CAP = FATE_AFTER + 1
WAIT_CAP = 15


# -----------------------------------------------------------------------------
# Requesters
# -----------------------------------------------------------------------------
def ring_moves(state, danp):
    """(next state, fate or None, new request) for one ring port.

    A state is ('idle',), ('ask', cycles waited) or ('fly', cycles since grant).
    """
    if state[0] == "idle":
        return [(("idle",), None, False), (("ask", 0), None, True)]
    if state[0] == "ask":
        return [(state, None, False)]
    age = state[1]
    if age < FATE_AFTER:
        return [(state, None, False)]
    if danp:
        return [(("idle",), None, False), (("ask", 0), None, True)]
    moves = [(state, None, False)]
    for ok in (True, False):
        moves.append((("idle",), ok, False))
        moves.append((("ask", 0), ok, True))
    return moves


def step_state(state, granted):
    if granted:
        return ("fly", 1)
    if state[0] == "fly":
        return ("fly", min(state[1] + 1, AGE_CAP))
    if state[0] == "ask":
        return ("ask", min(state[1] + 1, WAIT_CAP))
    return state


# -----------------------------------------------------------------------------
# Arbiter, as tm_dup_arb
# -----------------------------------------------------------------------------
def pick(pointer, ask):
    chosen = A
    for offset in (2, 1, 0):
        place = (pointer + offset) % 3
        if ask[place]:
            chosen = place
    return chosen


def arbitrate(st, ring, fates, relation, mark, records, open_count, il_asks):
    phase, pointer, mark_turn, queue = st["phase"], st["pointer"], st["mark_turn"], st["queue"]
    slot = phase == 1
    hold_a = relation == 2
    hold_b = relation == 1
    il_ask = il_asks and open_count < IL_DEFER
    side_record = records > 0
    side_mark = not side_record and mark and (not il_ask or mark_turn)
    side_il = not side_record and il_ask and (not mark or not mark_turn)
    ask = [ring[A][0] == "ask" and not hold_a, ring[B][0] == "ask" and not hold_b,
           side_record or il_ask or mark]
    long_a = ring[A][0] == "ask" and ring[A][1] >= URGENT_WAIT
    long_b = ring[B][0] == "ask" and ring[B][1] >= URGENT_WAIT
    urgent_a = (long_a and not hold_a) or (long_b and hold_b)
    urgent_b = (long_b and not hold_b) or (long_a and hold_a)
    urgent = urgent_a or urgent_b
    grant_commit = slot and bool(queue) and not urgent
    winner = None
    if slot and (urgent or not queue) and any(ask):
        if urgent:
            winner = B if urgent_b and (not urgent_a or pointer == B) else A
        else:
            winner = pick(pointer, ask)
    new_queue = list(queue[1:] if grant_commit else queue)
    for port in (A, B):
        if fates[port] is not None and port in queue:
            raise AssertionError("fate of port %d with its COMMIT still queued" % port)
        if fates[port]:
            new_queue.append(port)
    new_pointer = pointer
    if winner is not None:
        if winner == B and hold_a:
            new_pointer = A
        elif winner == A and hold_b:
            new_pointer = B
        elif winner == SIDE and (side_record or (side_mark and il_ask)):
            new_pointer = SIDE
        elif winner == SIDE:
            new_pointer = A
        else:
            new_pointer = (winner + 1) % 3
    grant_mark = winner == SIDE and side_mark
    grant_il = winner == SIDE and side_il
    new_mark_turn = 0 if grant_mark else (1 if grant_il else mark_turn)
    result = {
        "phase": 1 - phase,
        "pointer": new_pointer,
        "mark_turn": new_mark_turn,
        "queue": tuple(new_queue),
        "records": records - 1 if winner == SIDE and side_record else records,
        "mark": mark and not grant_mark,
    }
    return result, winner, grant_il, il_ask


# -----------------------------------------------------------------------------
# Search
# -----------------------------------------------------------------------------
def pack(st):
    return (st["phase"], st["pointer"], st["mark_turn"], st["queue"], st["ring"], st["relation"],
            st["mark"], st["records"], st["open"], st["il"], st["wait"])


def unpack(key):
    names = ("phase", "pointer", "mark_turn", "queue", "ring", "relation", "mark", "records", "open",
             "il", "wait")
    return dict(zip(names, key))


def successors(st, watch, danp):
    """Every next state, and the watched request's wait when it is granted."""
    out = []
    marks = [st["mark"]] if st["mark"] else [False, True]
    settles = [(st["records"], st["open"])]
    if st["open"]:
        settles += [(st["records"] + 1, st["open"] - 1), (st["records"], st["open"] - 1)]
    il_moves = [st["il"]]
    if watch == SIDE and not st["il"]:
        il_moves = [False, True]
    moves = itertools.product(ring_moves(st["ring"][A], danp), ring_moves(st["ring"][B], danp), marks,
                              settles, il_moves)
    for (ring_a, fate_a, new_a), (ring_b, fate_b, new_b), mark, settle, il in moves:
        ring = (ring_a, ring_b)
        wait = st["wait"]
        starts = [settle]
        if watch == SIDE and il and not st["il"]:
            # at arrival any deferrals and owed record writes within the limit
            starts = [(owed, opened) for owed in range(IL_DEFER + 1) for opened in range(IL_DEFER)
                      if owed + opened <= IL_DEFER]
            wait = 0
        waits = [wait]
        if watch in (A, B) and wait < 0 and (new_a if watch == A else new_b):
            waits = [-1, 0]
        relations = [0]
        if ring_a[0] == "ask" and ring_b[0] == "ask":
            relations = [0, 1, 2] if (new_a or new_b) else [st["relation"]]
        for (records, open_count), wait_now, relation in itertools.product(starts, waits, relations):
            base = dict(st, ring=ring, relation=relation)
            result, winner, grant_il, il_ask = arbitrate(base, ring, (fate_a, fate_b), relation, mark,
                                                         records, open_count, il)
            granted = (winner == A, winner == B)
            nxt = dict(result)
            nxt["ring"] = tuple(step_state(ring[port], granted[port]) for port in (A, B))
            both_ask = nxt["ring"][A][0] == "ask" and nxt["ring"][B][0] == "ask"
            nxt["relation"] = relation if both_ask else 0
            nxt["open"] = open_count
            nxt["il"] = il
            nxt["wait"] = wait_now
            done = None
            if watch == SIDE and il:
                if grant_il:
                    done = wait_now
                nxt["wait"] = wait_now + 1 if il_ask else 0
            elif watch in (A, B) and wait_now >= 0:
                if granted[watch]:
                    done = wait_now
                nxt["wait"] = wait_now + 1
            if done is not None:
                out.append((None, done))
            else:
                out.append((pack(nxt), None))
    return out


def longest_wait(watch, danp=False):
    start = {"phase": 0, "pointer": A, "mark_turn": 0, "queue": (), "ring": (("idle",), ("idle",)),
             "relation": 0, "mark": False, "records": 0, "open": 0, "il": False, "wait": -1}
    seen = {pack(start)}
    frontier = [pack(start)]
    longest = -1
    while frontier:
        following = []
        for key in frontier:
            for nxt, done in successors(unpack(key), watch, danp):
                if done is not None:
                    longest = max(longest, done)
                elif nxt not in seen:
                    seen.add(nxt)
                    following.append(nxt)
        frontier = following
    return longest, len(seen)


if __name__ == "__main__":
    runs = {"ring": [("ring A", A, False), ("ring B", B, False)],
            "danp": [("ring A, DANP", A, True), ("ring B, DANP", B, True)],
            "interlink": [("interlink", SIDE, False)]}
    chosen = sys.argv[1:] or ["ring", "danp", "interlink"]
    for name in chosen:
        for label, watch, danp in runs[name]:
            cycles, states = longest_wait(watch, danp)
            print("%-14s longest wait %3d cycles, %d states" % (label, cycles, states))
