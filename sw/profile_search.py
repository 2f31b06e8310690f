#!/usr/bin/env python3
# ==============================================================================
# profile_search.py
# Searches reference profiles and AW, writes scw_profiles.h
# ==============================================================================

import math
import os
import random
import sys

Z_FULL          = 160
Z_REDUCED       = 40
COLUMNS         = 24
MATRICES        = 4
MAX_ROWS        = 4
SEED            = 0x5C1D9C
SEED_MEMORY_3   = 0x5C1D93

AW_BITS         = 64
AW_HIT_DISTANCE = 8
AW_MAX_RUN      = 4

# Name, memory, rows, degree 4 columns
RATES = (
    ("rate_5_6", 2, 4, 8),
    ("rate_7_8", 2, 3, 6),
)
RATES_MEMORY_3 = (
    ("m3_rate_5_6", 3, 4, 8),
    ("m3_rate_7_8", 3, 3, 6),
)


# ------------------------------------------------------------------------------
# Nonzero pattern
# ------------------------------------------------------------------------------

def parity_entries(rows):
    information = COLUMNS - rows
    entries = []
    for j in range(rows):
        entries.append((0, j, information + j))
        if j < rows - 1:
            entries.append((0, j + 1, information + j))
    return entries


def matrix_plan(memory, rows, heavy_columns, rng):
    """Return, per column, the list of matrices that hold its entries."""
    if memory == 2:
        return matrix_plan_memory_2(rows, heavy_columns, rng)
    return matrix_plan_memory_3(rows, heavy_columns, rng)


def matrix_plan_memory_2(rows, heavy_columns, rng):
    information = COLUMNS - rows
    plan = [[] for _ in range(COLUMNS)]

    for j in range(rows):
        plan[information + j].append(0)
        if j < rows - 1:
            plan[information + j].append(0)
    plan[COLUMNS - 1] += [1, 2]

    for c in range(information):
        plan[c] += [0, 1, 2]

    # Extra entries go to B1 and B2 only, because B0 already holds the
    # bidiagonal parity part.
    extras = [1 + (n % 2) for n in range(heavy_columns + rows - 1)]
    rng.shuffle(extras)
    for n in range(rows - 1):
        plan[information + n].append(extras.pop())
    heavy = rng.sample(range(information), heavy_columns)
    for c in sorted(heavy):
        plan[c].append(extras.pop())
    return plan


def matrix_plan_memory_3(rows, heavy_columns, rng):
    """Degree 4 columns touch every matrix, the others skip the fullest."""
    information = COLUMNS - rows
    plan = [[] for _ in range(COLUMNS)]
    count = [0] * 4

    for j in range(rows):
        plan[information + j].append(0)
        count[0] += 1
        if j < rows - 1:
            plan[information + j].append(0)
            count[0] += 1

    # Parity columns reach degree 3 through B1 to B3
    extras = [1 + (n % 3) for n in range(rows + 1)]
    rng.shuffle(extras)
    for n in range(rows - 1):
        plan[information + n].append(extras.pop())
    plan[COLUMNS - 1] += sorted(extras)
    for m in extras + [plan[information + n][-1] for n in range(rows - 1)]:
        count[m] += 1

    heavy = set(rng.sample(range(information), heavy_columns))
    for c in sorted(heavy):
        plan[c] += [0, 1, 2, 3]
        for m in range(4):
            count[m] += 1
    light = [c for c in range(information) if c not in heavy]
    rng.shuffle(light)
    for c in light:
        skipped = max(range(4), key=lambda m: (count[m], rng.random()))
        plan[c] += [m for m in range(4) if m != skipped]
        for m in range(4):
            count[m] += m != skipped
    return plan


def pattern_cost(matrices, rows, placement):
    edges = sum(len(p) for p in placement)
    per_row = [0] * rows
    per_matrix_row = [[0] * rows for _ in range(matrices)]
    repeats = 0
    for entries in placement:
        seen = set()
        for m, j in entries:
            per_row[j] += 1
            per_matrix_row[m][j] += 1
            if j in seen:
                repeats += 1
            seen.add(j)
    row_target = edges / rows
    cost = sum((n - row_target) ** 2 for n in per_row) * 4
    for m in range(matrices):
        target = sum(per_matrix_row[m]) / rows
        cost += sum((n - target) ** 2 for n in per_matrix_row[m])
    return cost + repeats


def place_rows(matrices, rows, plan, rng):
    """Give each planned entry a row, keeping rows and matrices balanced."""
    information = COLUMNS - rows
    fixed = set(parity_entries(rows))
    placement = []
    movable = []
    for c in range(COLUMNS):
        entries = []
        taken = {m: set() for m in range(matrices)}
        for m, j, col in fixed:
            if col == c:
                entries.append((m, j))
                taken[m].add(j)
        for m in plan[c][len(entries):] if c >= information else plan[c]:
            free = [j for j in range(rows) if j not in taken[m]]
            j = rng.choice(free)
            taken[m].add(j)
            movable.append((c, len(entries)))
            entries.append((m, j))
        placement.append(entries)

    # Anneal the row choices
    cost = pattern_cost(matrices, rows, placement)
    best, best_cost = [list(p) for p in placement], cost
    steps = 30000
    for step in range(steps):
        temperature = 2.0 * (1.0 - step / steps) + 0.01
        first = rng.choice(movable)
        if rng.random() < 0.5:
            m = placement[first[0]][first[1]][0]
            second = rng.choice([s for s in movable
                                 if placement[s[0]][s[1]][0] == m])
            moves = [(first, placement[second[0]][second[1]][1]),
                     (second, placement[first[0]][first[1]][1])]
        else:
            moves = [(first, rng.randrange(rows))]

        saved = [(c, n, placement[c][n]) for (c, n), _ in moves]
        for (c, n), j in moves:
            placement[c][n] = (placement[c][n][0], j)
        legal = all(len(set(p)) == len(p) for p in placement)
        trial = pattern_cost(matrices, rows, placement) if legal else None
        if trial is not None and (trial <= cost or rng.random()
                                  < math.exp((cost - trial) / temperature)):
            cost = trial
            if cost < best_cost:
                best, best_cost = [list(p) for p in placement], cost
        else:
            for c, n, entry in saved:
                placement[c][n] = entry
    return best


# ------------------------------------------------------------------------------
# Four-cycle enumeration on the coupled protograph
# ------------------------------------------------------------------------------

def four_cycles(memory, rows, entries):
    """List every 4-cycle class of the infinite coupled protograph.

    A class is reported once, translated so that its first check row block
    is 0, as a dict {entry index: coefficient}. The lifted cycle closes when
    the weighted sum of shifts is 0 modulo Z.
    """
    index = {(m, j, c): n for n, (m, j, c) in enumerate(entries)}
    checks = [(t, j) for t in range(memory + 1) for j in range(rows)]
    cycles = []
    for j1 in range(rows):
        for t2, j2 in checks:
            if t2 == 0 and j2 <= j1:
                continue
            shared = []
            for u in range(t2 - memory, 1):
                for c in range(COLUMNS):
                    a = index.get((-u, j1, c))
                    b = index.get((t2 - u, j2, c))
                    if a is not None and b is not None:
                        shared.append((a, b))
            for x in range(len(shared)):
                for y in range(x + 1, len(shared)):
                    a_x, b_x = shared[x]
                    a_y, b_y = shared[y]
                    weights = {}
                    for n, w in ((a_x, 1), (b_x, -1), (b_y, 1), (a_y, -1)):
                        weights[n] = weights.get(n, 0) + w
                    cycles.append({n: w for n, w in weights.items() if w})
    return cycles


def closes(cycle, shifts, z):
    return sum(w * shifts[n] for n, w in cycle.items()) % z == 0


def search_shifts(entries, cycles, rng):
    """Min-conflicts search for shifts free of 4-cycles at both sizes."""
    by_entry = [[] for _ in entries]
    for k, cycle in enumerate(cycles):
        for n in cycle:
            by_entry[n].append(k)

    for _ in range(50):
        shifts = [rng.randrange(Z_REDUCED) for _ in entries]
        for _ in range(20000):
            bad = [k for k, cyc in enumerate(cycles)
                   if closes(cyc, shifts, Z_REDUCED)]
            if not bad:
                break
            n = rng.choice(list(cycles[rng.choice(bad)]))
            scores = []
            for value in range(Z_REDUCED):
                shifts[n] = value
                hits = sum(closes(cycles[k], shifts, Z_REDUCED)
                           for k in by_entry[n])
                scores.append((hits, rng.random(), value))
            shifts[n] = min(scores)[2]
        else:
            continue
        break
    else:
        sys.exit("profile_search: no 4-cycle-free shifts at Z = %d" % Z_REDUCED)

    return shifts


def six_cycles(rows, entries):
    """List every 6-cycle class of the infinite coupled protograph."""
    index = {(m, j, c): n for n, (m, j, c) in enumerate(entries)}

    def neighbours(t, j):
        return [((t - m, c), index[(m, j, c)]) for m, jj, c in entries
                if jj == j]

    found = {}
    for j0 in range(rows):
        start = (0, j0)
        near_start = dict(neighbours(*start))
        for x, edge_ax in near_start.items():
            for (t1, j1) in [(x[0] + m, j) for m, j, c in entries
                             if c == x[1]]:
                if (t1, j1) == start:
                    continue
                edge_bx = index[(t1 - x[0], j1, x[1])]
                for y, edge_by in neighbours(t1, j1):
                    if y == x:
                        continue
                    for (t2, j2) in [(y[0] + m, j) for m, j, c in entries
                                     if c == y[1]]:
                        if (t2, j2) in ((t1, j1), start):
                            continue
                        edge_cy = index[(t2 - y[0], j2, y[1])]
                        for w, edge_cw in neighbours(t2, j2):
                            if w in (x, y) or w not in near_start:
                                continue
                            edge_aw = near_start[w]
                            low = min(0, t1, t2)
                            key = frozenset(
                                (t - low, j, v[0] - low, v[1]) for t, j, v in
                                ((0, j0, x), (t1, j1, x), (t1, j1, y),
                                 (t2, j2, y), (t2, j2, w), (0, j0, w)))
                            if key in found:
                                continue
                            weights = {}
                            for n, sign in ((edge_ax, 1), (edge_bx, -1),
                                            (edge_by, 1), (edge_cy, -1),
                                            (edge_cw, 1), (edge_aw, -1)):
                                weights[n] = weights.get(n, 0) + sign
                            found[key] = {n: s for n, s in weights.items() if s}
    return list(found.values())


def lift_shifts(shifts, cycles, rng):
    """Pick the Z = 160 shifts among the lifts of the Z = 40 ones.

    Only the top digit (shift // 40) is chosen, so 4-cycles stay absent at
    both sizes. A coordinate descent then removes 6-cycles at Z = 160.
    """
    digits = Z_FULL // Z_REDUCED
    live = [cyc for cyc in cycles if closes(cyc, shifts, Z_REDUCED)]
    by_entry = [[] for _ in shifts]
    for k, cycle in enumerate(live):
        for n in cycle:
            by_entry[n].append(k)

    lifted = [s + Z_REDUCED * rng.randrange(digits) for s in shifts]
    for _ in range(50):
        for n in rng.sample(range(len(lifted)), len(lifted)):
            base = lifted[n] % Z_REDUCED
            scores = []
            for digit in range(digits):
                lifted[n] = base + Z_REDUCED * digit
                hits = sum(closes(live[k], lifted, Z_FULL) for k in by_entry[n])
                scores.append((hits, digit))
            lifted[n] = base + Z_REDUCED * min(scores)[1]
        if not any(closes(cyc, lifted, Z_FULL) for cyc in live):
            break
    return lifted


def build_profile(memory, rows, heavy_columns, rng):
    plan = matrix_plan(memory, rows, heavy_columns, rng)
    placement = place_rows(memory + 1, rows, plan, rng)
    entries = sorted((m, j, c) for c in range(COLUMNS)
                     for m, j in placement[c])
    cycles = four_cycles(memory, rows, entries)
    hexagons = six_cycles(rows, entries)
    shifts = search_shifts(entries, cycles, rng)

    # Shifts that are 4-cycle free modulo 40 stay free modulo 160, because
    # a sum that is 0 modulo 160 is also 0 modulo 40.
    shifts = lift_shifts(shifts, hexagons, rng)
    for z in (Z_FULL, Z_REDUCED):
        left = sum(closes(cyc, shifts, z) for cyc in cycles)
        if left:
            sys.exit("profile_search: %d 4-cycles left at Z = %d" % (left, z))
    table = {e: s for e, s in zip(entries, shifts)}
    census = {
        "four": len(cycles),
        "six": len(hexagons),
        "six_reduced": sum(closes(c, shifts, Z_REDUCED) for c in hexagons),
        "six_full": sum(closes(c, shifts, Z_FULL) for c in hexagons),
    }
    return table, census


# ------------------------------------------------------------------------------
# Alignment word
# ------------------------------------------------------------------------------

def binomial_cdf(n, k):
    total = 0
    term = 1
    for i in range(0, min(n, k) + 1):
        if i:
            term = term * (n - i + 1) // i
        total += term
    return total / 2.0 ** n


def aw_disagreements(word):
    """Disagreements between the AW and itself shifted by d, d = 1..63."""
    result = []
    for d in range(1, AW_BITS):
        overlap = (1 << (AW_BITS - d)) - 1
        result.append(bin((word ^ (word >> d)) & overlap).count("1"))
    return result


def aw_score(word):
    """Guard shift first, then expected false hits at shifts past it.

    The guard is the largest D such that no shift of 1 to D bits can hit
    either polarity, whatever the neighbouring bits are.
    """
    guard = 0
    false_hits = 0.0
    for d, a in enumerate(aw_disagreements(word), start=1):
        worst = min(a, AW_BITS - d - a)
        if worst > AW_HIT_DISTANCE and guard == d - 1:
            guard = d
        false_hits += binomial_cdf(d, AW_HIT_DISTANCE - a) if a <= 8 else 0.0
        b = AW_BITS - d - a
        false_hits += binomial_cdf(d, AW_HIT_DISTANCE - b) if b <= 8 else 0.0
    return guard, -2.0 * false_hits


def longest_run(word):
    bits = [(word >> i) & 1 for i in range(AW_BITS)]
    run = best = 1
    for i in range(1, AW_BITS):
        run = run + 1 if bits[i] == bits[i - 1] else 1
        best = max(best, run)
    return best


def run_fill_hits(word):
    """Count offsets where a run of equal signs next to the AW would hit."""
    hits = 0
    full = (1 << AW_BITS) - 1
    for d in range(1, AW_BITS):
        fill = (1 << d) - 1
        for level in (0, 1):
            high = (word >> d) | ((fill << (AW_BITS - d)) if level else 0)
            low = ((word << d) & full) | (fill if level else 0)
            for window in (high, low):
                distance = bin(window ^ word).count("1")
                if distance <= AW_HIT_DISTANCE or \
                        distance >= AW_BITS - AW_HIT_DISTANCE:
                    hits += 1
    return hits


def acceptable(word):
    return longest_run(word) <= AW_MAX_RUN and run_fill_hits(word) == 0


def search_aw(rng):
    best_word, best_score = None, None
    for _ in range(40):
        ones = rng.sample(range(AW_BITS), AW_BITS // 2)
        word = sum(1 << i for i in ones)
        score = aw_score(word) if acceptable(word) else None
        for _ in range(1500):
            one = rng.choice([i for i in range(AW_BITS) if word >> i & 1])
            zero = rng.choice([i for i in range(AW_BITS) if not word >> i & 1])
            trial = word ^ (1 << one) ^ (1 << zero)
            if not acceptable(trial):
                continue
            trial_score = aw_score(trial)
            if score is None or trial_score >= score:
                word, score = trial, trial_score
        if score is not None and (best_score is None or score > best_score):
            best_word, best_score = word, score
    return best_word, best_score


# ------------------------------------------------------------------------------
# Header output
# ------------------------------------------------------------------------------

def format_table(table, rows, field):
    lines = []
    for m in range(MATRICES):
        lines.append("        {")
        for j in range(MAX_ROWS):
            values = []
            for c in range(COLUMNS):
                shift = table.get((m, j, c)) if j < rows else None
                if field == "mask":
                    values.append("1" if shift is not None else "0")
                else:
                    values.append("%3d" % (shift if shift is not None else 0))
            lines.append("            {" + ", ".join(values) + "},")
        lines.append("        },")
    return lines


def write_header(path, aw, profiles):
    out = []
    rule = "/* " + "=" * 74 + " */"
    out.append(rule)
    out.append("/* %-74s */" % "scw_profiles.h")
    out.append("/* %-74s */" % "Reference profiles and AW, generated by profile_search.py")
    out.append(rule)
    out.append("")
    out.append("#ifndef SCW_PROFILES_H")
    out.append("#define SCW_PROFILES_H")
    out.append("")
    out.append("#include <stdint.h>")
    out.append("")
    out.append("#define SCW_Z           %d" % Z_FULL)
    out.append("#define SCW_Z_REDUCED   %d" % Z_REDUCED)
    out.append("#define SCW_COLUMNS     %d" % COLUMNS)
    out.append("#define SCW_MATRICES    %d" % MATRICES)
    out.append("#define SCW_MAX_ROWS    %d" % MAX_ROWS)
    out.append("#define SCW_MAX_EDGES   80")
    out.append("")
    out.append("/* Bit i is line bit i of the frame. Slot 1 frames carry ~SCW_AW. */")
    out.append("#define SCW_AW          0x%016XULL" % aw)
    out.append("")
    out.append("/* The reduced build takes every shift modulo SCW_Z_REDUCED. */")
    out.append("typedef struct {")
    out.append("    uint8_t memory;")
    out.append("    uint8_t rows;")
    out.append("    uint8_t mask[SCW_MATRICES][SCW_MAX_ROWS][SCW_COLUMNS];")
    out.append("    uint8_t shift[SCW_MATRICES][SCW_MAX_ROWS][SCW_COLUMNS];")
    out.append("} scw_profile_t;")
    for name, memory, rows, table in profiles:
        rate = name[name.index("rate_") + 5:].replace("_", "/")
        out.append("")
        out.append("/* " + "-" * 74 + " */")
        out.append("/* %-74s */" % ("Rate %s, memory %d, R = %d" % (rate, memory, rows)))
        out.append("/* " + "-" * 74 + " */")
        out.append("")
        out.append("static const scw_profile_t scw_profile_%s = {" % name)
        out.append("    %d," % memory)
        out.append("    %d," % rows)
        for field in ("mask", "shift"):
            out.append("    {")
            out += format_table(table, rows, field)
            out.append("    },")
        out.append("};")
    out.append("")
    out.append("#endif")
    with open(path, "w") as handle:
        handle.write("\n".join(out) + "\n")


def write_summary(aw, aw_result, profiles, censuses):
    guard, false_hits = aw_result
    print("AW 0x%016X  ones %d  longest run %d  guard shift %d  "
          "expected false hits per frame boundary %.3g"
          % (aw, bin(aw).count("1"), longest_run(aw), guard, -false_hits))
    for name, memory, rows, table in profiles:
        census = censuses[name]
        print("%s: %d edges, protograph cycle classes: %d of length 4, "
              "%d of length 6; 6-cycle classes closed at Z = 40: %d, "
              "at Z = 160: %d"
              % (name, len(table), census["four"], census["six"],
                 census["six_reduced"], census["six_full"]))
        for m in range(memory + 1):
            for j in range(rows):
                row = []
                for c in range(COLUMNS):
                    s = table.get((m, j, c))
                    row.append("%3s" % ("-" if s is None else s))
                print("  B%d r%d %s" % (m, j, " ".join(row)))


def main():
    rng = random.Random(SEED)
    profiles = []
    censuses = {}
    for name, memory, rows, heavy in RATES:
        table, classes = build_profile(memory, rows, heavy, rng)
        profiles.append((name, memory, rows, table))
        censuses[name] = classes
    aw, aw_result = search_aw(rng)

    # Memory 3 runs from its own seed, so the memory-2 profiles and the AW
    # keep the values they had before memory 3 was added.
    rng = random.Random(SEED_MEMORY_3)
    for name, memory, rows, heavy in RATES_MEMORY_3:
        table, classes = build_profile(memory, rows, heavy, rng)
        profiles.append((name, memory, rows, table))
        censuses[name] = classes

    here = os.path.dirname(os.path.abspath(__file__))
    write_header(os.path.join(here, "scw_profiles.h"), aw, profiles)
    write_summary(aw, aw_result, profiles, censuses)


if __name__ == "__main__":
    main()
