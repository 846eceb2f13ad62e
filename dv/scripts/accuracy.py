#!/usr/bin/env python3

import sys

import numpy as np

NUM_PHI = 72
SEGMENTS = 8
HALF = 4
REACH = 7
TOWER_MAX = 0x3FFFF / 256.0
JET_MAX = 0xFFFF
TOWER_SAT_RAW = 511
LIMIT = 1.0
MAX_PRINTED = 20
SUM_MAX = 0xFFFF
PHASE_BINS = 144
BIN_DEGREES = 2.5
MAGNITUDE_LSB = 2.0
MAGNITUDE_FRACTION = 0.005
PHASE_FLOOR = 4.0
ZERO = 1e-9
BLOCK = 3
BLOCK_COLUMNS = NUM_PHI // BLOCK
BLOCK_REACH = 2


class DumpError(Exception):
    pass


def numbers(words, count, where, base=10):
    if len(words) != count:
        raise DumpError(f"{where}: {len(words)} fields, expected {count}")
    try:
        return [int(word, base) for word in words]
    except ValueError as error:
        raise DumpError(f"{where}: {error}") from None


def read_dump(path):
    with open(path) as dump:
        lines = [(number, line.split()) for number, line in enumerate(dump, 1)]
    lines = [(number, words) for number, words in lines if words]
    if not lines or lines[0][1][:1] != ["accuracy"]:
        raise DumpError("no accuracy header line")
    head = lines[0][1]
    if len(head) != 7 or head[1::2] != ["rows", "phi", "top_n"]:
        raise DumpError(f"line {lines[0][0]}: bad header")
    rows, phi, top_n = numbers(head[2::2], 3, "header")
    if phi != NUM_PHI or not 0 < rows <= 64 or not 0 < top_n <= 32:
        raise DumpError("header sizes out of range")

    events = []
    index = 1
    closing = None
    while index < len(lines):
        number, words = lines[index]
        where = f"line {number}"
        if words[0] == "end_of_dump":
            closing = numbers(words[1:], 1, where)[0]
            index += 1
            break
        if words[0] != "event" or len(words) != 10:
            raise DumpError(f"{where}: expected an event line")
        event = dict(number=words[1], line=number)
        fields = dict(zip(words[2::2], words[3::2]))
        try:
            event["pus_mode"] = int(fields["pus_mode"])
            event["seed_thr"] = int(fields["seed_thr"])
        except (KeyError, ValueError):
            raise DumpError(f"{where}: bad event fields") from None
        cal = np.zeros((rows, SEGMENTS, 3))
        jcal = np.zeros((rows, SEGMENTS, 3))
        mask = np.zeros((rows, NUM_PHI), dtype=bool)
        raw = np.zeros((rows, NUM_PHI), dtype=np.int64)
        index += 1
        for row in range(rows):
            block = lines[index:index + 4]
            if len(block) != 4 or [words[0] for _, words in block] != \
                    ["cal", "jcal", "mask", "towers"]:
                raise DumpError(f"{where}: ring {row} incomplete")
            for (number, words) in block:
                where = f"line {number}"
                if numbers(words[1:2], 1, where)[0] != row:
                    raise DumpError(f"{where}: ring out of order")
                if words[0] in ("cal", "jcal"):
                    values = numbers(words[2:], 3 * SEGMENTS, where)
                    target = cal if words[0] == "cal" else jcal
                    target[row] = np.array(values, dtype=float).reshape(SEGMENTS, 3)
                elif words[0] == "mask":
                    bits = numbers(words[2:], 1, where, 16)[0]
                    mask[row] = [(bits >> p) & 1 for p in range(NUM_PHI)]
                else:
                    raw[row] = numbers(words[2:], NUM_PHI, where)
            index += 4
        if index + 5 >= len(lines) or lines[index][1][0] != "jets" or \
                lines[index + 1][1][0] != "lrj" or lines[index + 2][1][0] != "lrjs" or \
                lines[index + 3][1][0] != "sums" or lines[index + 4][1][0] != "sum_words" or \
                lines[index + 5][1] != ["end"]:
            raise DumpError(f"event at line {event['line']}: jet lists, sums or end missing")
        event["jets"] = numbers(lines[index][1][1:], top_n, f"line {lines[index][0]}", 16)
        index += 1
        number, words = lines[index]
        if len(words) != 5 or words[1::2] != ["seed_thr", "thr"]:
            raise DumpError(f"line {number}: bad large-radius threshold line")
        event["lrj_seed_thr"], event["lrj_thr"] = numbers(words[2::2], 2, f"line {number}")
        event["lrjs"] = numbers(lines[index + 1][1][1:], top_n, f"line {lines[index + 1][0]}", 16)
        index += 1
        number, words = lines[index + 1]
        if len(words) != 9 or words[1::3] != ["sum_eta", "ht_eta", "ht_thr"]:
            raise DumpError(f"line {number}: bad sums line")
        event["sum_eta"] = numbers(words[2:4], 2, f"line {number}")
        event["ht_eta"] = numbers(words[5:7], 2, f"line {number}")
        event["ht_thr"] = numbers(words[8:9], 1, f"line {number}")[0]
        number, words = lines[index + 2]
        event["sum_words"] = numbers(words[1:], 4, f"line {number}", 16)
        index += 4
        if raw.min() < 0 or raw.max() > TOWER_SAT_RAW:
            raise DumpError(f"event at line {event['line']}: raw ET out of range")
        event.update(cal=cal, jcal=jcal, mask=mask, raw=raw)
        events.append(event)
    if closing is None or index != len(lines):
        raise DumpError("dump not closed by end_of_dump (test cut short?)")
    if closing != len(events):
        raise DumpError(f"end_of_dump counts {closing} events, dump holds {len(events)}")
    return rows, events


def highest_segment(value, breakpoints):
    """Index of the highest segment whose breakpoint value reaches, -1 if none."""
    reached = value[..., None] >= breakpoints
    last = SEGMENTS - 1 - np.argmax(reached[..., ::-1], axis=-1)
    return np.where(reached.any(axis=-1), last, -1)


def calibrate_towers(event):
    raw = np.where(event["mask"], 0, event["raw"])
    x = raw.astype(float)
    cal = event["cal"]
    segment = highest_segment(x, cal[:, None, :, 0])
    pick = np.clip(segment, 0, None)[..., None]
    bp, slope, offset = (np.take_along_axis(cal[:, None, :, i].repeat(NUM_PHI, 1), pick,
                                            axis=-1)[..., 0] for i in range(3))
    y = offset + slope / 256.0 * (x - bp)
    y = np.where(segment < 0, 0.0, y)
    y = np.minimum(y, TOWER_MAX)
    y = np.where(raw == 0, 0.0, y)
    y = np.where(raw == TOWER_SAT_RAW, TOWER_MAX, y)
    return y, y >= TOWER_MAX


def calibrate_jet(value, breakpoints, slopes, offsets):
    if value <= 0.0:
        return 0.0
    segment = int(highest_segment(np.array(value), breakpoints))
    if segment < 0:
        return 0.0
    y = offsets[segment] + slopes[segment] / 1024.0 * (value - breakpoints[segment])
    return min(y, float(JET_MAX))


def expected_jet(event, et, saturated, eta, phi):
    rows = et.shape[0]
    padded = np.zeros((rows + 2 * REACH, NUM_PHI))
    padded[REACH:REACH + rows] = et
    flagged = np.zeros(padded.shape, dtype=bool)
    flagged[REACH:REACH + rows] = saturated

    def box(row_from, row_to, phi_from, phi_to, source=padded):
        columns = np.arange(phi + phi_from, phi + phi_to + 1) % NUM_PHI
        return source[REACH + eta + row_from:REACH + eta + row_to + 1][:, columns]

    if box(-HALF, HALF, -HALF, HALF, flagged).any():
        return None
    total = box(-HALF, HALF, -HALF, HALF).sum()
    if event["pus_mode"]:
        strips = np.array([box(-REACH, -HALF - 1, -HALF, HALF).sum(),
                           box(HALF + 1, REACH, -HALF, HALF).sum(),
                           box(-HALF, HALF, -REACH, -HALF - 1).sum(),
                           box(-HALF, HALF, HALF + 1, REACH).sum()])
        total = max(0.0, total - (strips.sum() - strips.max()))
    jcal = event["jcal"][eta]
    return calibrate_jet(total, jcal[:, 0], jcal[:, 1], jcal[:, 2])


def shifted(padded, rows, row_shift, phi_shift):
    """Towers at (eta + row_shift, phi + phi_shift) for every eta, phi of the grid."""
    return np.roll(padded[REACH + row_shift:REACH + row_shift + rows], -phi_shift, axis=1)


def find_jets(event, et, saturated):
    """Every jet of the event as (eta, phi, integer ET), by the seed rule in ET units."""
    rows = et.shape[0]
    padded = np.zeros((rows + 2 * REACH, NUM_PHI))
    padded[REACH:REACH + rows] = et
    seed = et >= event["seed_thr"]
    for row_shift in range(1, HALF + 1):
        for phi_shift in range(-HALF, HALF + 1):
            seed &= et > shifted(padded, rows, row_shift, phi_shift)
            seed &= et >= shifted(padded, rows, -row_shift, phi_shift)
    top = np.ones(et.shape, dtype=bool)
    flat = np.zeros(et.shape, dtype=bool)
    for k in range(1, HALF + 1):
        top &= (et >= np.roll(et, -k, axis=1)) & (et >= np.roll(et, k, axis=1))
        flat |= et == np.roll(et, -k, axis=1)
    clean = top & ~flat
    last_top = NUM_PHI - 1 - np.argmax(top[:, ::-1], axis=1)
    fallback = ~clean.any(axis=1)[:, None] & (np.arange(NUM_PHI)[None, :] == last_top[:, None])
    seed &= top & (~flat | fallback)
    jets = []
    for eta, phi in zip(*np.nonzero(seed)):
        value = expected_jet(event, et, saturated, int(eta), int(phi))
        integer = JET_MAX if value is None else min(JET_MAX, int(np.floor(value + 0.5)))
        jets.append((int(eta), int(phi), integer, value))
    return jets


def in_range(eta, limits):
    return limits[0] <= eta <= limits[1]


def missing_vector(weights, phis):
    """Magnitude and phase in degrees of minus the vector sum, in double precision."""
    angle = np.radians((np.asarray(phis, dtype=float) + 0.5) * 5.0)
    x = -np.sum(np.asarray(weights, dtype=float) * np.cos(angle))
    y = -np.sum(np.asarray(weights, dtype=float) * np.sin(angle))
    if abs(x) < ZERO and abs(y) < ZERO:
        return 0.0, None
    return float(np.hypot(x, y)), float(np.degrees(np.arctan2(y, x)) % 360.0)


class SumFigures:
    """Worst figures of one missing sum over a dump."""

    def __init__(self, name):
        self.name = name
        self.checked = 0
        self.phase_checked = 0
        self.below_floor = 0
        self.zero = 0
        self.overflow = 0
        self.worst_error = 0.0
        self.worst_relative = 0.0
        self.worst_margin = 0.0
        self.worst_bins = 0

    def check(self, where, word, magnitude, phase, misses):
        value = word & 0xFFFF
        bin_seen = (word >> 16) & 0xFF
        flag = (word >> 24) & 1
        where = f"{where} {self.name} 0x{word:08x}"
        if word >> 25 or bin_seen >= PHASE_BINS:
            misses.append(f"{where}: not a sum word")
            return
        tolerance = max(MAGNITUDE_LSB, MAGNITUDE_FRACTION * magnitude)
        if flag:
            self.overflow += 1
            if value != SUM_MAX or magnitude + tolerance < SUM_MAX:
                misses.append(f"{where}: overflow, double model {magnitude:.4f}")
        elif magnitude - tolerance > SUM_MAX:
            misses.append(f"{where}: no overflow, double model {magnitude:.4f}")
            return
        else:
            self.checked += 1
            error = abs(value - magnitude)
            self.worst_error = max(self.worst_error, error)
            if MAGNITUDE_FRACTION * magnitude >= MAGNITUDE_LSB:
                self.worst_relative = max(self.worst_relative, error / magnitude)
            self.worst_margin = max(self.worst_margin, error / tolerance)
            if error > tolerance:
                misses.append(f"{where}: magnitude {value}, double model {magnitude:.4f}")
        if phase is None:
            self.zero += 1
            if value != 0 or bin_seen != 0:
                misses.append(f"{where}: zero vector, expected magnitude 0 and bin 0")
            return
        if magnitude < PHASE_FLOOR:
            self.below_floor += 1
            return
        self.phase_checked += 1
        expected_bin = int(phase // BIN_DEGREES) % PHASE_BINS
        distance = abs(bin_seen - expected_bin)
        distance = min(distance, PHASE_BINS - distance)
        self.worst_bins = max(self.worst_bins, distance)
        if distance > 1:
            misses.append(f"{where}: bin {bin_seen}, double model {phase:.4f} degrees "
                          f"(bin {expected_bin})")

    def figure(self):
        return (f"FIGURE accuracy {self.name} checked={self.checked} "
                f"max_error={self.worst_error:.4f} LSB "
                f"max_relative={100.0 * self.worst_relative:.4f} % (from 400 LSB) "
                f"max_of_limit={self.worst_margin:.4f} "
                f"phase_checked={self.phase_checked} max_phase_bins={self.worst_bins} "
                f"below_floor={self.below_floor} zero={self.zero} overflow={self.overflow}")


def check_scalar(where, name, word, expected, misses):
    """ET and HT are exact: the sum rounded half up, limited with the overflow bit."""
    rounded = int(np.floor(expected + 0.5))
    value = word & 0xFFFF
    flag = (word >> 24) & 1
    where = f"{where} {name} 0x{word:08x}"
    if word >> 25 or (word >> 16) & 0xFF:
        misses.append(f"{where}: not a scalar sum word")
    elif flag != (rounded > SUM_MAX) or value != min(rounded, SUM_MAX):
        misses.append(f"{where}: {value} overflow {flag}, double model {expected:.4f}")


def check_sums(event, et, jets, figures, misses):
    rows = et.shape[0]
    where = f"event {event['number']}"
    towers = np.array([in_range(eta, event["sum_eta"]) for eta in range(rows)])
    columns = et[towers].sum(axis=0)
    words = event["sum_words"]
    check_scalar(where, "ET", words[0], float(columns.sum()), misses)
    magnitude, phase = missing_vector(columns, range(NUM_PHI))
    figures[0].check(where, words[2], magnitude, phase, misses)

    kept = [(phi, integer) for eta, phi, integer, _ in jets
            if integer >= event["ht_thr"] and in_range(eta, event["ht_eta"])]
    check_scalar(where, "HT", words[1], float(sum(integer for _, integer in kept)), misses)
    magnitude, phase = missing_vector([integer for _, integer in kept], [phi for phi, _ in kept])
    figures[1].check(where, words[3], magnitude, phase, misses)


def blocks(values):
    """Sums over 3 x 3 towers, the missing rows of a short last block row as zero."""
    rows = values.shape[0]
    block_rows = -(-rows // BLOCK)
    padded = np.zeros((block_rows * BLOCK, NUM_PHI), dtype=float)
    padded[:rows] = values
    return padded.reshape(block_rows, BLOCK, BLOCK_COLUMNS, BLOCK).sum(axis=(1, 3))


def find_lrjs(event, et, saturated):
    """Every large-radius jet as (eta, phi, integer ET, S in ET units or None if saturated)."""
    block_et = blocks(et)
    block_sat = blocks(saturated.astype(float)) > 0
    block_rows = block_et.shape[0]
    padded = np.zeros((block_rows + 2 * BLOCK_REACH, BLOCK_COLUMNS))
    padded[BLOCK_REACH:BLOCK_REACH + block_rows] = block_et
    flagged = np.zeros(padded.shape, dtype=bool)
    flagged[BLOCK_REACH:BLOCK_REACH + block_rows] = block_sat

    def shifted_blocks(source, row_shift, column_shift):
        start = BLOCK_REACH + row_shift
        return np.roll(source[start:start + block_rows], -column_shift, axis=1)

    seed = block_et >= event["lrj_seed_thr"]
    for row_shift in range(1, BLOCK_REACH + 1):
        for column_shift in range(-BLOCK_REACH, BLOCK_REACH + 1):
            seed &= block_et > shifted_blocks(padded, row_shift, column_shift)
            seed &= block_et >= shifted_blocks(padded, -row_shift, column_shift)
    top = np.ones(block_et.shape, dtype=bool)
    flat = np.zeros(block_et.shape, dtype=bool)
    for k in range(1, BLOCK_REACH + 1):
        top &= (block_et >= np.roll(block_et, -k, axis=1)) & \
            (block_et >= np.roll(block_et, k, axis=1))
        flat |= block_et == np.roll(block_et, -k, axis=1)
    clean = top & ~flat
    last_top = BLOCK_COLUMNS - 1 - np.argmax(top[:, ::-1], axis=1)
    fallback = ~clean.any(axis=1)[:, None] & \
        (np.arange(BLOCK_COLUMNS)[None, :] == last_top[:, None])
    seed &= top & (~flat | fallback)

    total = np.zeros(block_et.shape)
    window_sat = np.zeros(block_et.shape, dtype=bool)
    for row_shift in range(-BLOCK_REACH, BLOCK_REACH + 1):
        for column_shift in range(-BLOCK_REACH, BLOCK_REACH + 1):
            total += shifted_blocks(padded, row_shift, column_shift)
            window_sat |= shifted_blocks(flagged, row_shift, column_shift)

    lrjs = []
    for row, column in zip(*np.nonzero(seed)):
        value = float(total[row, column])
        if window_sat[row, column]:
            lrjs.append((BLOCK * int(row) + 1, BLOCK * int(column) + 1, JET_MAX, None))
        elif value >= event["lrj_thr"]:
            integer = min(JET_MAX, int(np.floor(value + 0.5)))
            lrjs.append((BLOCK * int(row) + 1, BLOCK * int(column) + 1, integer, value))
    return lrjs


class LrjFigures:
    """Large-radius ET against S in double precision."""

    def __init__(self):
        self.checked = 0
        self.saturated = 0
        self.clamped = 0
        self.worst_error = 0.0

    def check(self, event, rows, lrjs, misses):
        listed = [((word >> 16) & 0x3F, (word >> 22) & 0x7F) for word in event["lrjs"] if word]
        if listed != listed_order(lrjs, len(event["lrjs"])):
            misses.append(f"event {event['number']}: large-radius list positions {listed}, "
                          f"double model {listed_order(lrjs, len(event['lrjs']))}")
        found = {(eta, phi): value for eta, phi, _, value in lrjs}
        for word in event["lrjs"]:
            if word == 0:
                continue
            rtl_et = word & 0xFFFF
            eta = (word >> 16) & 0x3F
            phi = (word >> 22) & 0x7F
            flag = (word >> 29) & 1
            where = f"event {event['number']} large-radius 0x{word:08x} (eta {eta}, phi {phi})"
            if eta >= rows or phi >= NUM_PHI or word >> 30:
                misses.append(f"{where}: not a large-radius word")
                continue
            if (eta, phi) not in found:
                misses.append(f"{where}: no seed of the double model there")
                continue
            value = found[(eta, phi)]
            if value is None:
                self.saturated += 1
                if rtl_et != JET_MAX or not flag:
                    misses.append(f"{where}: saturated tower, expected ET 0xffff with the flag")
                continue
            self.checked += 1
            if value > JET_MAX:
                self.clamped += 1
            error = abs(rtl_et - min(value, float(JET_MAX)))
            self.worst_error = max(self.worst_error, error)
            if error > LIMIT:
                misses.append(f"{where}: ET {rtl_et}, double model {value:.4f}")
            elif rtl_et == 0 or flag != (rtl_et == JET_MAX):
                misses.append(f"{where}: ET {rtl_et} with saturated flag {flag}")

    def figure(self):
        return (f"FIGURE accuracy lrjs={self.checked} max_error={self.worst_error:.4f} LSB "
                f"clamped={self.clamped} saturated={self.saturated}")


def listed_order(jets, top_n):
    ordered = sorted((jet for jet in jets if jet[2] > 0), key=lambda jet: (-jet[2], jet[0], jet[1]))
    return [(eta, phi) for eta, phi, _, _ in ordered[:top_n]]


def main():
    if len(sys.argv) != 2:
        print("usage: dv/scripts/accuracy.py DUMP", file=sys.stderr)
        return 2
    path = sys.argv[1]
    try:
        rows, events = read_dump(path)
    except (OSError, DumpError) as error:
        print(f"accuracy: {path}: unreadable dump: {error}")
        return 2

    checked = 0
    saturated_windows = 0
    worst = 0.0
    misses = []
    figures = [SumFigures("missing_et"), SumFigures("missing_ht")]
    lrj_figures = LrjFigures()
    for event in events:
        et, saturated = calibrate_towers(event)
        jets = find_jets(event, et, saturated)
        check_sums(event, et, jets, figures, misses)
        lrj_figures.check(event, rows, find_lrjs(event, et, saturated), misses)
        listed = [((word >> 16) & 0x3F, (word >> 22) & 0x7F) for word in event["jets"] if word]
        if listed != listed_order(jets, len(event["jets"])):
            misses.append(f"event {event['number']}: jet list positions {listed}, "
                          f"double model {listed_order(jets, len(event['jets']))}")
        for word in event["jets"]:
            if word == 0:
                continue
            rtl_et = word & 0xFFFF
            eta = (word >> 16) & 0x3F
            phi = (word >> 22) & 0x7F
            flag = (word >> 29) & 1
            where = f"event {event['number']} jet 0x{word:08x} (eta {eta}, phi {phi})"
            if eta >= rows or phi >= NUM_PHI or word >> 30:
                misses.append(f"{where}: not a jet word")
                continue
            expected = expected_jet(event, et, saturated, eta, phi)
            if expected is None:
                saturated_windows += 1
                if rtl_et != JET_MAX or not flag:
                    misses.append(f"{where}: saturated window, expected ET 0xffff with the flag")
                continue
            checked += 1
            error = abs(rtl_et - expected)
            worst = max(worst, error)
            if error > LIMIT:
                misses.append(f"{where}: ET {rtl_et}, double model {expected:.4f}")
            elif rtl_et == 0 or flag != (rtl_et == JET_MAX):
                misses.append(f"{where}: ET {rtl_et} with saturated flag {flag}")

    for miss in misses[:MAX_PRINTED]:
        print(f"MISS   {miss}")
    print(f"accuracy: {path}: {len(events)} events, {checked} jets checked, "
          f"{saturated_windows} saturated windows, {len(misses)} misses")
    print(f"FIGURE accuracy jets={checked} max_error={worst:.4f} LSB")
    print(lrj_figures.figure())
    for figure in figures:
        print(figure.figure())
    if checked == 0:
        print("accuracy: no jet checked")
        return 2
    if lrj_figures.checked == 0:
        print("accuracy: no large-radius jet checked")
        return 2
    for figure in figures:
        if figure.checked == 0 or figure.phase_checked == 0:
            print(f"accuracy: no {figure.name} magnitude or phase checked")
            return 2
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
