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
        if index + 1 >= len(lines) or lines[index][1][0] != "jets" or \
                lines[index + 1][1] != ["end"]:
            raise DumpError(f"event at line {event['line']}: jet list or end missing")
        event["jets"] = numbers(lines[index][1][1:], top_n, f"line {lines[index][0]}", 16)
        index += 2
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
    for event in events:
        et, saturated = calibrate_towers(event)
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
    if checked == 0:
        print("accuracy: no jet checked")
        return 2
    print(f"FIGURE accuracy jets={checked} max_error={worst:.4f} LSB")
    return 1 if misses else 0


if __name__ == "__main__":
    sys.exit(main())
