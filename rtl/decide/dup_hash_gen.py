#!/usr/bin/env python3
# =============================================================================
# dup_hash_gen.py : set index masks of the duplicate table
# =============================================================================
import argparse
import os
import random
import re
import sys

ROOT = os.path.normpath(os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", ".."))
TABLE = os.path.join(ROOT, "rtl", "include", "tm_dup_hash.vh")

ADDRESS_BITS = 48
INDEX_BITS = 8
BANKS = 2
WAYS = 4
STASH = 16
MAX_WEIGHT = 24

# GF(2^8) with x^8 + x^4 + x^3 + x^2 + 1
FIELD_POLY = 0x11D
FIELD_ORDER = 255
SUBFIELD_STEP = 17
SPREAD_SIZE = 17
NIBBLES = ADDRESS_BITS // 4
BANK1_SEED = 1
BANK1_ROUNDS = 4000


# -----------------------------------------------------------------------------
# GF(2) helpers
# -----------------------------------------------------------------------------
def rank(vectors):
    basis = {}
    count = 0
    for vector in vectors:
        while vector:
            top = vector.bit_length() - 1
            if top not in basis:
                basis[top] = vector
                count += 1
                break
            vector ^= basis[top]
    return count


def columns(masks):
    """Column j of a bank: the index bits that address bit j flips."""
    return [sum(((mask >> bit) & 1) << row for row, mask in enumerate(masks)) for bit in range(ADDRESS_BITS)]


def rows(cols):
    return [sum(((col >> row) & 1) << bit for bit, col in enumerate(cols)) for row in range(INDEX_BITS)]


def set_index(masks, address):
    return sum((bin(address & mask).count("1") & 1) << row for row, mask in enumerate(masks))


def lightest_basis(masks):
    """Lightest rows spanning the same row space, so every property is kept."""
    space = set()
    for combination in range(1, 1 << len(masks)):
        row = 0
        for index, mask in enumerate(masks):
            if combination >> index & 1:
                row ^= mask
        space.add(row)
    chosen = []
    for row in sorted(space, key=lambda value: (bin(value).count("1"), value)):
        if rank(chosen + [row]) > len(chosen):
            chosen.append(row)
        if len(chosen) == INDEX_BITS:
            break
    return chosen


# -----------------------------------------------------------------------------
# Field layouts
# -----------------------------------------------------------------------------
def field(start, width):
    return list(range(start, start + width))


def runs_of_eight():
    return [field(start, 8) for start in range(ADDRESS_BITS - 7)]


def five_bit_pairs():
    return [field(first, 5) + field(second, 5)
            for first in range(ADDRESS_BITS - 4) for second in range(first + 5, ADDRESS_BITS - 4)]


def four_bit_pairs():
    return [field(first, 4) + field(second, 4)
            for first in range(ADDRESS_BITS - 3) for second in range(first + 4, ADDRESS_BITS - 3)]


def nibble_pairs():
    return [field(4 * first, 4) + field(4 * second, 4)
            for first in range(NIBBLES) for second in range(first + 1, NIBBLES)]


# bank, layouts and the least rank they must reach
LAYOUTS = (
    (0, "every run of 8 consecutive bits", runs_of_eight, 8),
    (0, "every two separate 5-bit fields", five_bit_pairs, 8),
    (0, "every two separate 4-bit fields", four_bit_pairs, 7),
    (1, "every run of 8 consecutive bits", runs_of_eight, 8),
    (1, "every two 4-bit fields on nibble boundaries", nibble_pairs, 8),
)


def full_rank_failures(cols, layouts, least=INDEX_BITS):
    return [bits for bits in layouts if rank([cols[bit] for bit in bits]) < least]


# -----------------------------------------------------------------------------
# Construction
# -----------------------------------------------------------------------------
def field_powers():
    powers = []
    value = 1
    for _ in range(FIELD_ORDER):
        powers.append(value)
        value <<= 1
        if value & 0x100:
            value ^= FIELD_POLY
    return powers


POWERS = field_powers()


def bank0_columns():
    """Column j is beta^j for the first beta that passes bank 0's layouts."""
    for exponent in range(1, FIELD_ORDER):
        cols = [POWERS[(exponent * bit) % FIELD_ORDER] for bit in range(ADDRESS_BITS)]
        if rank(cols) < INDEX_BITS:
            continue
        if not any(full_rank_failures(cols, make(), least) for bank, _, make, least in LAYOUTS if bank == 0):
            return cols
    raise SystemExit("no field element passes bank 0")


def random_invertible(rng):
    while True:
        matrix = [rng.randrange(1, 16) for _ in range(4)]
        if rank(matrix) == 4:
            return matrix


def spread_columns(cosets, matrices):
    """Nibble i spans alpha^cosets[i] GF(16), so any two nibbles span GF(2^8)."""
    cols = []
    for coset, matrix in zip(cosets, matrices):
        basis = [POWERS[(coset + SUBFIELD_STEP * row) % FIELD_ORDER] for row in range(4)]
        for combination in matrix:
            col = 0
            for row in range(4):
                if combination >> row & 1:
                    col ^= basis[row]
            cols.append(col)
    return cols


def bank1_columns(bank0):
    """Anneal the nibble bases and cosets until every run of 8 bits is full rank.

    Full rank on pairs of 5-bit fields is preferred as well, so that such
    populations spread in both banks.
    """
    rng = random.Random(BANK1_SEED)
    runs = runs_of_eight()
    pairs = five_bit_pairs()

    def cost(cols):
        if rank(rows(bank0) + rows(cols)) < 2 * INDEX_BITS:
            return None
        return 1000 * len(full_rank_failures(cols, runs)) + len(full_rank_failures(cols, pairs))

    order = list(range(SPREAD_SIZE))
    rng.shuffle(order)
    cosets = order[:NIBBLES]
    spare = order[NIBBLES:]
    matrices = [random_invertible(rng) for _ in range(NIBBLES)]
    current = cost(spread_columns(cosets, matrices))
    best = (current if current is not None else 10 ** 9, list(cosets), list(matrices))

    for round_index in range(BANK1_ROUNDS):
        trial_cosets = list(cosets)
        trial_matrices = list(matrices)
        trial_spare = list(spare)
        pick = rng.random()
        if pick < 0.7:
            trial_matrices[rng.randrange(NIBBLES)] = random_invertible(rng)
        elif pick < 0.85:
            first, second = rng.sample(range(NIBBLES), 2)
            trial_cosets[first], trial_cosets[second] = trial_cosets[second], trial_cosets[first]
        else:
            slot = rng.randrange(NIBBLES)
            other = rng.randrange(len(trial_spare))
            trial_cosets[slot], trial_spare[other] = trial_spare[other], trial_cosets[slot]
        trial = cost(spread_columns(trial_cosets, trial_matrices))
        if trial is None:
            continue
        temperature = 2.0 * (1 - round_index / BANK1_ROUNDS) + 0.05
        if current is None or trial <= current or rng.random() < pow(2.718281828, (current - trial) / temperature):
            cosets, matrices, spare, current = trial_cosets, trial_matrices, trial_spare, trial
            if current < best[0]:
                best = (current, list(cosets), list(matrices))

    if best[0] >= 1000:
        raise SystemExit("bank 1 search left %d runs of 8 bits below full rank" % (best[0] // 1000))
    return spread_columns(best[1], best[2])


def generate():
    bank0 = bank0_columns()
    bank1 = bank1_columns(bank0)
    return [lightest_basis(rows(bank0)), lightest_basis(rows(bank1))]


# -----------------------------------------------------------------------------
# Table file
# -----------------------------------------------------------------------------
def write_table(banks, path):
    lines = [
        "// " + "=" * 77,
        "// tm_dup_hash.vh : set index masks of the duplicate table",
        "// " + "=" * 77,
        "// Generated by rtl/decide/dup_hash_gen.py, which also checks it. Do not edit.",
        "// Index bit i of bank b is the parity of src & HASHb_MASKS[48*i+:48].",
        "",
    ]
    for bank, masks in enumerate(banks):
        lines.append("localparam [%d*48-1:0] HASH%d_MASKS = {" % (INDEX_BITS, bank))
        for row in reversed(range(INDEX_BITS)):
            text = "%012x" % masks[row]
            separator = "," if row else " "
            lines.append("    48'h%s_%s_%s%s  // bit %d, %2d inputs"
                         % (text[0:4], text[4:8], text[8:12], separator, row, bin(masks[row]).count("1")))
        lines.append("};")
        lines.append("")
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


def read_table(path=TABLE):
    with open(path) as handle:
        text = handle.read()
    banks = []
    for bank in range(BANKS):
        block = re.search(r"HASH%d_MASKS\s*=\s*\{(.*?)\};" % bank, text, re.S)
        if block is None:
            raise ValueError("%s has no HASH%d_MASKS" % (path, bank))
        values = [int(value.replace("_", ""), 16)
                  for value in re.findall(r"48'h([0-9a-fA-F_]+)", re.sub(r"//[^\n]*", "", block.group(1)))]
        if len(values) != INDEX_BITS:
            raise ValueError("HASH%d_MASKS holds %d masks" % (bank, len(values)))
        banks.append(list(reversed(values)))
    return banks


# -----------------------------------------------------------------------------
# Proof of the layouts
# -----------------------------------------------------------------------------
def check(banks):
    failures = []
    for bank, text, make, least in LAYOUTS:
        layouts = make()
        bad = full_rank_failures(columns(banks[bank]), layouts, least)
        status = "FAIL" if bad else "ok"
        print("%-4s bank %d: %s, %d layouts, rank %d or more" % (status, bank, text, len(layouts), least))
        for bits in bad[:5]:
            failures.append("bank %d: bits %s below rank %d" % (bank, bits, least))
    both = rank(banks[0] + banks[1])
    print("%-4s banks 0 and 1 together: rank %d of 16" % ("ok" if both == 16 else "FAIL", both))
    if both != 2 * INDEX_BITS:
        failures.append("the two banks together have rank %d" % both)
    for bank, masks in enumerate(banks):
        heaviest = max(bin(mask).count("1") for mask in masks)
        print("%-4s bank %d: at most %d inputs per index bit" % ("ok" if heaviest <= MAX_WEIGHT else "FAIL",
                                                                bank, heaviest))
        if heaviest > MAX_WEIGHT:
            failures.append("bank %d has an index bit of %d inputs" % (bank, heaviest))
    return failures


# -----------------------------------------------------------------------------
# Measured fill of random populations
# -----------------------------------------------------------------------------
def fill(banks, sources):
    """Stash use and evictions when the sources arrive once each, in order."""
    used = [[0] * (1 << INDEX_BITS) for _ in range(BANKS)]
    stash = 0
    evicted = 0
    for address in sources:
        index = [set_index(banks[bank], address) for bank in range(BANKS)]
        free = [WAYS - used[bank][index[bank]] for bank in range(BANKS)]
        if free[0] or free[1]:
            bank = 1 if free[1] > free[0] else 0
            used[bank][index[bank]] += 1
        elif stash < STASH:
            stash += 1
        else:
            evicted += 1
    return stash, evicted


def measure(banks, populations, size, seed):
    rng = random.Random(seed)
    stash_use = {}
    evictions = 0
    for _ in range(populations):
        sources = set()
        while len(sources) < size:
            sources.add(rng.getrandbits(ADDRESS_BITS))
        stash, evicted = fill(banks, sorted(sources, key=lambda _: rng.random()))
        stash_use[stash] = stash_use.get(stash, 0) + 1
        evictions += evicted
    print("%d random populations of %d sources (seed %d)" % (populations, size, seed))
    for stash in sorted(stash_use):
        print("  stash entries %2d: %d populations" % (stash, stash_use[stash]))
    print("  evictions: %d" % evictions)


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check", action="store_true")
    parser.add_argument("--measure", type=int, metavar="POPULATIONS")
    parser.add_argument("--size", type=int, default=1024)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--table", default=TABLE)
    args = parser.parse_args()

    if args.measure:
        measure(read_table(args.table), args.measure, args.size, args.seed)
        return 0

    banks = read_table(args.table) if args.check else generate()
    failures = check(banks)
    for line in failures:
        print(line)
    if failures:
        return 1
    if not args.check:
        write_table(banks, args.table)
        print("wrote %s" % os.path.relpath(args.table, ROOT))
    return 0


if __name__ == "__main__":
    sys.exit(main())
