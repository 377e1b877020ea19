#!/usr/bin/env python3
"""Stimulus and floating-point model of the egress pacer.

Writes the stimulus that the testbench replays (stim.txt) and the egress word
counts that the model predicts at every ODU4 frame (expect.txt).
"""

import argparse
import math
import os
import random

import numpy as np

MF_CYCLES = 42038.0  # 80 OTU4 frames of 510 beats at 436.75 Mbeat/s, in 450 MHz cycles
FRAME_CYCLES = MF_CYCLES / 80
CONTEXTS = 80
ODU_WORDS = 478
SLOT_WORDS = 477
RD_LATENCY = 4
OUT_DEPTH = 8
FILL_LAG = 3  # cycles from a committed read to the fill
REFUSE_LAG = 2  # cycles from a committed read to its refusal
BANKS = 8
REFUSE_COUNT = 2  # staged writes in the bank under the head that refuse a read
RAM_READ_LAG = 2  # cycles from an accepted read to its bank RAM read, which holds a retirement
ENGINE_CYCLES = 35  # rate engine, one Cm per job
TARGET_PER_SLOT = 8
MIN_TARGET = 8
KP = 2.0 ** -12
UNDERFLOW_WORDS = 4
LAG_RIPPLE = 3  # whole words of credit that the fill term still counts
HORIZON = 8  # cycles of credit growth in the priority
KEY_WORD = 4  # one word of priority
PRELOAD_CYCLE = 100  # before the tables are in force, so no context has left its wait
FLUSH_LAG = 2  # cycles from a flip to the buffer flush, with a table walk of 2 cycles
SETTLE_CYCLES = 7  # cycles from the flush until a restarted context may leave its wait

# Buffer load of a full ODU4: each bank holds a staged write in 12% of cycles, and 1% of reads
# are refused after their commit. An accepted read holds its bank's retirement for a cycle and a
# late refusal stages two writes, so the draws below are lower than those shares. They were set
# from the model's own counts over four seeds that no case uses.
FULL_WRITES = 0.105  # one staged write in a bank, per bank and cycle
FULL_LATE = 0.0085  # both ports write the bank under the head of the read arriving now
PAIR_WRITES = 0.0533  # two staged writes in a bank in one cycle, per bank and cycle

NOMINAL = {"odu0": 454.00, "odu1": 911.82, "odu2": 3662.65, "odu2e": 3794.84, "odu3": 14712.68}
SLOTS = {"odu0": 1, "odu1": 2, "odu2": 8, "odu2e": 8, "odu3": 31}
WORDS_PER_GBIT = 364.905  # ODUflex words per multiframe for each Gbit/s


class Context:
    def __init__(self, ctx, kind, first_slot, slots, cm_nominal, ppm, port, steady=True,
                 step=None, preload=0, table_cm=None, cm_offset=None):
        self.ctx = ctx
        self.kind = kind
        self.first_slot = first_slot
        self.slots = slots
        self.cm_nominal = cm_nominal
        # CM_NOMINAL as written in the table, when it does not match the client
        self.table_cm = cm_nominal if table_cm is None else table_cm
        # Cm arrival, in cycles after the end of the multiframe it counts
        self.cm_offset = cm_offset
        self.ppm = ppm
        self.port = port
        self.steady = steady  # held to the ideal clock after settling
        self.words_per_mf = cm_nominal * (1 + ppm * 1e-6)
        self.rate = self.words_per_mf / MF_CYCLES
        # A step (multiframe, ppm) changes the offset from that multiframe on, and the ideal
        # clock is the one after the step. Preloaded words arrive as a burst before the start.
        self.step = step
        self.preload = preload
        if step:
            self.rate = cm_nominal * (1 + step[1] * 1e-6) / MF_CYCLES

    def words_in(self, mf):
        if self.step and mf >= self.step[0]:
            return self.cm_nominal * (1 + self.step[1] * 1e-6)
        return self.words_per_mf


def scenario(name, rng):
    """Contexts, frames, settling frames and disturbances of one test case."""
    ctxs = []
    opts = {"frames": 450, "settle": 200, "writes": 0.03, "drop": 0.02,
            "stalls": [], "sf": [], "outage": [], "reset": None, "reslot": [], "measure": True,
            "burst": False, "skip": 0.0, "banks": False, "gaps": [], "late": 0.005,
            "trace": False, "zero": [], "readd": [], "ideal_from": None, "cases": False,
            "refuse_last": [], "pair": False, "runs": None, "seed": None}
    if name == "ppm":
        ctxs.append(Context(0, "odu0", 0, 1, 454.00, +100, 0))
        ctxs.append(Context(1, "odu0", 40, 1, 454.00, -100, 1))
    elif name == "flex":
        ctxs.append(Context(5, "flex", 0, 80, 36252.0, +20, 0))
    elif name == "odu3":
        ctxs.append(Context(0, "odu3", 0, 31, NOMINAL["odu3"], +50, 0))
        for i in range(49):
            ctxs.append(Context(1 + i, "odu0", 31 + i, 1, 454.00,
                                rng.uniform(-100, 100), rng.randrange(2)))
    elif name == "burst":
        # Cm of every context comes in one burst per multiframe, one per cycle on each port,
        # as the demapper reports them, and a few Cm are missing to change the burst
        ctxs.append(Context(0, "odu3", 0, 31, NOMINAL["odu3"], -39, 1))
        for i in range(19):
            ctxs.append(Context(1 + i, "odu0", 31 + i, 1, 454.00,
                                rng.uniform(-100, 100), rng.randrange(2)))
        opts.update(frames=1200, settle=200, burst=True, skip=0.05)
    elif name == "stress":
        kinds = ["odu0", "odu1", "odu2", "odu0", "odu1", "odu0", "odu2", "odu0"]
        slot = 0
        for i, k in enumerate(kinds):
            ctxs.append(Context(i * 9, k, slot, SLOTS[k], NOMINAL[k],
                                rng.uniform(-100, 100), i % 2))
            slot += SLOTS[k]
        opts.update(frames=560, settle=200, writes=0.10, drop=0.05, measure=False)
        opts["stalls"] = [(int(FRAME_CYCLES * f), int(d)) for f, d in
                          [(150, 40), (210, 120), (260, 300), (330, 64), (420, 200)]]
        opts["sf"] = [(9, 240, 330)]
        opts["reset"] = (int(FRAME_CYCLES * 380), 20)
    elif name in ("full", "full-seed2", "pairs", "busy-runs"):
        # Every slot in use, with the mix and offsets of the full isolation test, the buffer
        # load of a full ODU4 and TREADY low in 2% of cycles. The seed2 case draws the same
        # statistics from another seed. In the pairs case both ports write a bank in one cycle,
        # so it holds two staged writes and then one, and each bank is again busy in 12% of
        # cycles. In the busy-runs case only the bank under the head of the ODU3 takes writes,
        # one a cycle for 4 to 7 cycles, in runs that start in 0.2% of cycles, as when both
        # ports keep staging writes into one bank. There are no other busy banks and no late
        # refusals, so every refusal comes from the runs.
        for ctx, kind, slot, slots, cm, ppm, port in [
                (34, "odu3", 0, 31, NOMINAL["odu3"], -39, 1),
                (26, "flex", 31, 8, 3794.0, -98, 1),
                (21, "odu2", 39, 8, NOMINAL["odu2"], -53, 0),
                (43, "odu1", 47, 2, NOMINAL["odu1"], -58, 1),
                (23, "flex", 49, 4, 0.95 * 4 * SLOT_WORDS, -31, 1),
                (61, "odu2", 53, 8, NOMINAL["odu2"], 68, 0),
                (5, "odu1", 61, 2, NOMINAL["odu1"], 82, 0),
                (77, "flex", 63, 3, 0.95 * 3 * SLOT_WORDS, -16, 1)]:
            ctxs.append(Context(ctx, kind, slot, slots, cm, ppm, port))
        for i, (ctx, ppm, port) in enumerate([
                (73, 64, 1), (20, 15, 0), (67, 6, 0), (27, 65, 0), (9, 95, 0), (10, 37, 0),
                (65, 38, 0), (60, -10, 0), (69, -96, 0), (12, 99, 1), (4, 68, 0), (78, 81, 1),
                (49, 1, 0), (56, 53, 0)]):
            ctxs.append(Context(ctx, "odu0", 66 + i, 1, NOMINAL["odu0"], ppm, port))
        opts.update(frames=600, settle=200, writes=FULL_WRITES, drop=0.02, banks=True,
                    late=FULL_LATE)
        if name == "full-seed2":
            opts["seed"] = 2
        if name == "pairs":
            opts.update(writes=PAIR_WRITES, pair=True)
        if name == "busy-runs":
            opts.update(writes=0.0, late=0.0, banks=False, runs=(34, 4, 7, 0.002))
    elif name == "highrate":
        # Several high-rate contexts on 79 slots, with the egress buffer's busy banks of a full
        # ODU4 and TREADY high throughout
        for ctx, kind, slot, slots, cm, ppm, port in [
                (34, "odu3", 0, 31, NOMINAL["odu3"], 0, 1),
                (12, "flex", 31, 20, 24 * WORDS_PER_GBIT, 0, 0),
                (50, "odu2", 51, 8, NOMINAL["odu2"], 0, 0),
                (27, "odu2e", 59, 8, NOMINAL["odu2e"], 0, 1),
                (5, "odu1", 67, 2, NOMINAL["odu1"], 100, 0)]:
            ctxs.append(Context(ctx, kind, slot, slots, cm, ppm, port))
        for i, (ctx, ppm) in enumerate([(0, -100), (9, 100), (18, -73), (41, 58), (45, -21),
                                        (58, 94), (63, -46), (66, 12), (72, 81), (79, -88)]):
            ctxs.append(Context(ctx, "odu0", 69 + i, 1, NOMINAL["odu0"], ppm, i % 2))
        opts.update(frames=600, settle=200, writes=FULL_WRITES, drop=0.0, banks=True,
                    late=FULL_LATE)
    elif name == "transient":
        # Two contexts start 64 and 10 words above their target fill, from a burst that arrives
        # in one cycle, and step from +100 to -100 ppm (and back) at multiframe 3. Fill and
        # phase error are traced at every frame.
        ctxs.append(Context(7, "flex", 10, 40, 18000.0, +100, 0, step=(3, -100), preload=384))
        ctxs.append(Context(2, "odu0", 0, 1, 454.00, -100, 1, step=(3, +100), preload=18))
        opts.update(frames=450, settle=200, trace=True)
    elif name == "underflow":
        # The demapped words of one ODU0 stop twice while its selected copy stays good, once
        # for about six words, which the fill absorbs, and once for 30 frames, which empties
        # its buffer. Its Cm keeps arriving, so its credit keeps growing.
        ctxs.append(Context(2, "odu0", 0, 1, 454.00, +40, 0))
        ctxs.append(Context(11, "odu0", 1, 1, 454.00, -70, 1, steady=False))
        ctxs.append(Context(30, "odu1", 2, 2, NOMINAL["odu1"], +25, 0))
        ctxs.append(Context(45, "odu2", 4, 8, NOMINAL["odu2"], -15, 1))
        opts["gaps"] = [(11, 220, 221), (11, 240, 270)]
    elif name == "restart":
        # The far end of port 0 restarts. Every context of that port fails together and gets no
        # word and no Cm for 90 frames, so its first Cm after the outage comes three periods
        # after the last one before. The ODU2 comes last in the Cm order, and the ODU0 on port 1
        # is not touched.
        for i in range(6):
            ctxs.append(Context(41 + i, "odu0", i, 1, NOMINAL["odu0"], rng.uniform(-100, 100), 0))
        ctxs.append(Context(40, "odu1", 6, 2, NOMINAL["odu1"], -35, 0))
        ctxs.append(Context(36, "odu2", 8, 8, NOMINAL["odu2"], +60, 0))
        ctxs.append(Context(3, "odu0", 40, 1, NOMINAL["odu0"], -80, 1))
        opts.update(frames=600, measure=False)
        opts["outage"] = [([41, 42, 43, 44, 45, 46, 40, 36], 240, 330)]
    elif name == "zero":
        # The far end of port 0 restarts and is back in frame before its tables are loaded, so
        # after the outage its contexts get Cm 0 and no word for 140 frames before their data
        # returns. The ODU0 on port 1 is not touched.
        ctxs.append(Context(13, "odu0", 0, 1, NOMINAL["odu0"], -100, 0))
        ctxs.append(Context(65, "odu1", 1, 2, NOMINAL["odu1"], +70, 0))
        ctxs.append(Context(34, "odu2", 3, 8, NOMINAL["odu2"], -40, 0))
        ctxs.append(Context(3, "odu0", 40, 1, NOMINAL["odu0"], +30, 1))
        opts.update(frames=600, measure=False)
        opts["outage"] = [([13, 65, 34], 200, 240)]
        opts["zero"] = [([13, 65, 34], 240, 380)]
    elif name == "readd":
        # As in the zero case, but the context is removed at frame 300 and added again at frame
        # 310, when its data returns. The restart drops its history, so it must not start as
        # ODU-AIS for the Cm 0 it saw before its removal.
        ctxs.append(Context(13, "odu0", 0, 1, NOMINAL["odu0"], -100, 0))
        ctxs.append(Context(3, "odu0", 40, 1, NOMINAL["odu0"], +30, 1))
        opts.update(frames=600, measure=False)
        opts["outage"] = [([13], 200, 240)]
        opts["zero"] = [([13], 240, 300)]
        opts["readd"] = [(13, 300, 310)]
    elif name == "drain":
        # Contexts whose copy fails with words still buffered, for a long outage and for one of
        # two frames, as after a lost JC. Each must send its buffered words before ODU-AIS.
        ctxs.append(Context(3, "odu0", 0, 1, NOMINAL["odu0"], +50, 0, steady=False))
        ctxs.append(Context(17, "odu2", 1, 8, NOMINAL["odu2"], -20, 1, steady=False))
        ctxs.append(Context(40, "odu1", 9, 2, NOMINAL["odu1"], +30, 0, steady=False))
        ctxs.append(Context(62, "odu0", 40, 1, NOMINAL["odu0"], -80, 1))
        opts.update(frames=340, measure=False)
        opts["outage"] = [([3], 220, 240), ([17], 230, 232), ([40], 250, 300), ([17], 290, 292)]
    elif name == "refused":
        # As in the drain case, but the read that takes the last buffered word of each failed
        # context is refused, as when two writes reach the bank under its head. The word stays
        # buffered, so it must be read again and sent before ODU-AIS.
        ctxs.append(Context(3, "odu0", 0, 1, NOMINAL["odu0"], +50, 0, steady=False))
        ctxs.append(Context(17, "odu2", 1, 8, NOMINAL["odu2"], -20, 1, steady=False))
        ctxs.append(Context(40, "odu1", 9, 2, NOMINAL["odu1"], +30, 0, steady=False))
        ctxs.append(Context(62, "odu0", 40, 1, NOMINAL["odu0"], -80, 1))
        opts.update(frames=340, measure=False)
        opts["outage"] = [([3], 220, 240), ([17], 230, 232), ([40], 250, 300), ([17], 290, 292)]
        opts["refuse_last"] = [(3, 220), (17, 230), (40, 250), (17, 290)]
    elif name in ("early", "stale"):
        # An ODUflex whose CM_NOMINAL is 300 words below its true Cm restarts at a flip in
        # multiframe 1. Three ODU0 of lower context number report their Cm in the cycles before
        # the flip, so the rate engine is busy for 98 cycles after it. In the early case the
        # first Cm of the ODUflex after the restart comes 10 cycles after the flip and must
        # cancel its nominal job. In the stale case it came 5 cycles before the flip, still waits
        # at the flip and must not, so the nominal rate holds for a multiframe.
        base = 600
        for i, ppm in enumerate([+60, -45, +20]):
            ctxs.append(Context(1 + i, "odu0", i, 1, NOMINAL["odu0"], ppm, 0,
                                cm_offset=base + i))
        flip = int(MF_CYCLES) + base + 8
        ctxs.append(Context(20, "flex", 8, 16, 7200.0, +35, 0, steady=name == "early",
                            table_cm=6900.0, cm_offset=base + (18 if name == "early" else 3)))
        opts.update(frames=190, settle=78, ideal_from=84, cases=True)
        opts["reslot"] = [(flip - len(ctxs) - 1, 20, 2)]
    elif name == "reslot":
        # A 40-slot ODUflex whose other slots move while its first slot and slot count stay,
        # with the bank flip coming 40 or 2 cycles before the buffer's table walk ends
        ctxs.append(Context(3, "flex", 10, 40, 18000.0, +30, 0))
        ctxs.append(Context(0, "odu0", 0, 1, 454.00, -60, 1))
        opts.update(frames=320, measure=False)
        opts["reslot"] = [(int(FRAME_CYCLES * f), 3, 40 if i % 2 == 0 else 2)
                          for i, f in enumerate(range(210, 310, 10))]
    else:
        raise SystemExit("unknown scenario " + name)
    return ctxs, opts


def arrivals(c, frames):
    """GMP-like arrivals and Cm events of one context."""
    mfs = int(math.ceil(frames / 80)) + 1
    positions = SLOT_WORDS * c.slots
    events = []
    words = []
    acc = 0.0
    phase = c.first_slot * MF_CYCLES / (80 * SLOT_WORDS)
    for i in range(mfs):
        cm = int(math.floor(acc + c.words_in(i)) - math.floor(acc))
        acc += c.words_in(i)
        if i > 0:
            offset = c.first_slot * FRAME_CYCLES + 100 if c.cm_offset is None else c.cm_offset
            at = (i - 1) * MF_CYCLES + offset
            events.append((int(at), c.port, c.ctx, cm))
        j = np.arange(1, positions + 1, dtype=np.int64)
        data = (j * cm) % positions < cm
        times = i * MF_CYCLES + (j[data] - 0.5) * MF_CYCLES / positions + phase
        words.extend(int(t) for t in times)
    return events, words


def write_stimulus(path, ctxs, opts, rng):
    cycles = int(opts["frames"] * FRAME_CYCLES)
    lines = []
    # A table switch reorders the burst, here at every multiframe
    mfs = int(math.ceil(opts["frames"] / 80)) + 1
    rank = []
    for _ in range(mfs):
        order = [c.ctx for c in ctxs]
        if opts["burst"]:
            rng.shuffle(order)
        rank.append({ctx: k for k, ctx in enumerate(order)})
    for c in ctxs:
        events, words = arrivals(c, opts["frames"])
        # A failed far end sends neither words nor Cm
        for failed, start, end in opts["outage"]:
            if c.ctx in failed:
                lo, hi = int(start * FRAME_CYCLES), int(end * FRAME_CYCLES)
                words = [w for w in words if w < lo or w >= hi]
                events = [e for e in events if e[0] < lo or e[0] >= hi]
                lines.append((lo, 0, "F %d 1" % c.ctx))
                lines.append((hi, 0, "F %d 0" % c.ctx))
        # A far end without its tables sends Cm 0 and no word. Egress must keep at least the
        # nominal rate from the start of the failure until the data is back.
        for zeroed, start, end in opts["zero"]:
            if c.ctx in zeroed:
                lo, hi = int(start * FRAME_CYCLES), int(end * FRAME_CYCLES)
                words = [w for w in words if w < lo or w >= hi]
                events = [(at, port, ctx, 0 if lo <= at < hi else cm)
                          for at, port, ctx, cm in events]
                for failed, fail_start, _ in opts["outage"]:
                    if c.ctx in failed:
                        lo = min(lo, int(fail_start * FRAME_CYCLES))
                floor_end = hi + int(20 * FRAME_CYCLES)
                for readd_ctx, off, _ in opts["readd"]:
                    if readd_ctx == c.ctx:
                        floor_end = min(floor_end, int(off * FRAME_CYCLES))
                lines.append((lo, 0, "Q %d %d" % (c.ctx, floor_end)))
        # A removed context has no stream, and its entry is written back with the same slots
        for readd_ctx, off, on in opts["readd"]:
            if readd_ctx == c.ctx:
                lo, hi = int(off * FRAME_CYCLES), int(on * FRAME_CYCLES)
                words = [w for w in words if w < lo or w >= hi]
                events = [e for e in events if e[0] < lo or e[0] >= hi]
                lines.append((lo, 4, "O %d 0" % c.ctx))
                lines.append((hi, 4, "O %d 1" % c.ctx))
        for at, port, ctx, cm in events:
            if opts["burst"]:
                mf = int(at // MF_CYCLES)
                at = int(mf * MF_CYCLES + 80 * FRAME_CYCLES + 100 + rank[mf][ctx])
                if rng.random() < opts["skip"]:
                    continue
                if at < cycles:
                    lines.append((at, 0, "C %d %d %d" % (port, ctx, cm)))
                    lines.append((at, 0, "C %d %d %d" % (1 - port, ctx, (cm + 777) % 65536)))
            elif at < cycles:
                lines.append((at, 0, "C %d %d %d" % (port, ctx, cm)))
                # The copy on the other port must be ignored
                lines.append((at + 7, 0, "C %d %d %d" % (1 - port, ctx, (cm + 777) % 65536)))
        for gap_ctx, start, end in opts["gaps"]:
            if gap_ctx == c.ctx:
                lo, hi = int(start * FRAME_CYCLES), int(end * FRAME_CYCLES)
                words = [w for w in words if w < lo or w >= hi]
        for sf_ctx, start, end in opts["sf"]:
            if sf_ctx == c.ctx:
                lo, hi = int(start * FRAME_CYCLES), int(end * FRAME_CYCLES)
                words = [w for w in words if w < lo or w >= hi]
                lines.append((lo, 0, "F %d 1" % c.ctx))
                lines.append((hi, 0, "F %d 0" % c.ctx))
        for _ in range(c.preload):
            lines.append((PRELOAD_CYCLE, 1, "W %d" % c.ctx))
        for w in words:
            if w < cycles:
                lines.append((w, 1, "W %d" % c.ctx))
    for at, length in opts["stalls"]:
        lines.append((at, 2, "R 0"))
        lines.append((at + length, 2, "R 1"))
    for t in range(1000, cycles):
        if rng.random() < opts["drop"]:
            lines.append((t, 3, "D"))
        if opts["banks"]:
            mask = sum(1 << b for b in range(BANKS) if rng.random() < opts["writes"])
            if mask:
                for _ in range(2 if opts["pair"] else 1):
                    lines.append((t, 3, "N %d" % mask))
        elif rng.random() < opts["writes"]:
            lines.append((t, 3, "N"))
        if rng.random() < opts["late"]:
            lines.append((t, 3, "L"))
    if opts["runs"]:
        ctx, shortest, longest, share = opts["runs"]
        t = 1000
        while t < cycles:
            if rng.random() < share:
                length = rng.randint(shortest, longest)
                lines.append((t, 3, "B %d %d" % (ctx, length)))
                t += length
            t += 1
    for ctx, frame in opts["refuse_last"]:
        lines.append((int(frame * FRAME_CYCLES), 3, "K %d" % ctx))
    for at, ctx, walk in opts["reslot"]:
        lines.append((at, 4, "M %d %d" % (ctx, walk)))
    if opts["reset"]:
        lines.append((opts["reset"][0], 4, "Z %d" % opts["reset"][1]))
    lines.sort()
    with open(path, "w") as f:
        ideal_from = opts["settle"] if opts["ideal_from"] is None else opts["ideal_from"]
        f.write("H %d %d %d %d %d %d %d\n" % (cycles, len(ctxs), int(FRAME_CYCLES * 1000),
                                             opts["settle"], 1 if opts["measure"] else 0,
                                             1 if opts["trace"] else 0, ideal_from))
        for c in ctxs:
            f.write("X %d %d %d %d %.12e %d\n" % (c.ctx, c.slots, int(round(c.table_cm * 65536)),
                                                 c.port, c.rate, 1 if c.steady else 0))
        for at, _, text in lines:
            f.write("%d %s\n" % (at, text))
        f.write("%d E\n" % cycles)
    return lines, cycles


class PeriodEstimate:
    """Multiframe period learnt from the spacing of each context's Cm."""

    def __init__(self):
        self.period = MF_CYCLES
        self.seeded = False
        self.reject = 0
        self.last = {}
        self.stray = set()

    def restart(self, ctx, now):
        self.last[ctx] = now
        self.stray.discard(ctx)

    def update(self, ctx, now):
        if ctx in self.last:
            delta = now - self.last[ctx]
            if not self.seeded:
                if delta >= 1024:
                    self.period = delta
                    self.seeded = True
            elif abs(delta - self.period) < self.period / 8:
                self.period += (delta - self.period) / 32
                self.reject = 0
                self.stray.discard(ctx)
            elif ctx not in self.stray:
                # Only a second stray interval in a row of the same context counts
                self.stray.add(ctx)
            elif self.reject == 3:
                self.period = delta
                self.reject = 0
            else:
                self.reject += 1
        self.last[ctx] = now


def run_model(lines, cycles, ctxs, window_start):
    """Cycle model of the loop and of the three-stage scheduler, in floating point."""
    ids = [c.ctx for c in ctxs]
    m = len(ids)
    target = [max(MIN_TARGET, TARGET_PER_SLOT * c.slots) for c in ctxs]
    index = {ctx: i for i, ctx in enumerate(ids)}
    sel = {c.ctx: c.port for c in ctxs}
    est = PeriodEstimate()
    failed = {}
    restart = {}
    rate_ff = [c.table_cm / est.period for c in ctxs]
    waiting = {}
    stale = set()  # contexts whose waiting Cm arrived before their restart
    nominal_due = {}  # nominal rate jobs, by context, with the cycle of their flip
    flips = {}
    flushes = {}
    hold = [0] * m
    cases = [0, 0]  # restarts with a Cm waiting, Cm arrivals while a nominal job waits
    rates_due = []
    engine_free = 0
    running = [False] * m
    lag = [0.0] * m
    key = [0] * m
    rate = [0.0] * m
    fill = [0] * m
    avail = [0] * m
    # Reads committed 1 to FILL_LAG - 1 cycles ago, which the fill does not show yet
    reads = [-1] * (FILL_LAG - 1)
    counted = -1
    cand = -1
    alt = -1
    reads_done = [0] * m
    group_best = []
    # Staged writes per bank, and the banks whose RAM an accepted read takes in this cycle and
    # in the next two, which keep their oldest entry for that cycle
    staged = [0] * BANKS
    ram_read = [0] * (RAM_READ_LAG + 1)
    run_bank = -1
    run_left = 0
    # A committed read goes out from a register, so its word comes one cycle later than the
    # buffer latency. A refused read stays in the line without a word and frees its credit there.
    flight = [-1] * (RD_LATENCY + 1)
    request = -1
    refund = -1
    out = []
    credit = OUT_DEPTH
    ready = True
    count = [0] * m
    # Lowest and highest count less rate times time, just before and after every word
    low = [math.inf] * m
    high = [-math.inf] * m
    samples = []
    trace = []
    underflows = []
    next_sample = FRAME_CYCLES
    # Cycles that each bank ends with a staged write, reads and refusals, and cycles with TREADY
    # low, from the opening of the window
    busy = [0] * BANKS
    reads_seen = 0
    reads_refused = 0
    ready_low = 0
    by_cycle = {}
    for at, _, text in lines:
        by_cycle.setdefault(at, []).append(text)

    for t in range(cycles):
        lag_now = list(lag)
        if t == window_start:
            for i, c in enumerate(ctxs):
                low[i] = high[i] = count[i] - c.rate * t

        # Restart at the flip of the cycle before. The context waits for its target fill again,
        # its next Cm only sets its arrival time, and a nominal rate job is queued for it.
        for ctx in flips.get(t - 1, ()):
            i = index[ctx]
            running[i] = False
            lag[i] = 0.0
            rate[i] = 0.0
            restart[ctx] = True
            nominal_due[ctx] = t - 1
            if ctx in waiting and waiting[ctx][1] < t - 1:
                stale.add(ctx)
                cases[0] += 1
            hold[i] = t + FLUSH_LAG + SETTLE_CYCLES

        # Bank state
        for b in range(BANKS):
            if staged[b] and not (ram_read[0] >> b) & 1:
                staged[b] -= 1
        ram_read = ram_read[1:] + [0]

        late = False
        drop = False
        for text in by_cycle.get(t, ()):
            f = text.split()
            if f[0] == "W":
                fill[index[int(f[1])]] += 1
            elif f[0] == "C":
                port, ctx, cm = int(f[1]), int(f[2]), int(f[3])
                if sel.get(ctx) == port:
                    waiting[ctx] = (cm, t)
                    stale.discard(ctx)
                    if ctx in nominal_due:
                        cases[1] += 1
            elif f[0] == "F":
                failed[int(f[1])] = f[2] == "1"
                if f[2] == "1":
                    restart[int(f[1])] = True
            elif f[0] == "M":
                # The bench writes every entry, one a cycle, then flips
                flip = t + m + 1
                flips.setdefault(flip, []).append(int(f[1]))
                flushes.setdefault(flip + FLUSH_LAG, []).append(int(f[1]))
            elif f[0] == "R":
                ready = f[1] == "1"
            elif f[0] == "D":
                drop = True
            elif f[0] == "N":
                mask = int(f[1]) if len(f) > 1 else (1 << BANKS) - 1
                for b in range(BANKS):
                    staged[b] += (mask >> b) & 1
            elif f[0] == "B":
                i = index[int(f[1])]
                run_bank = (ids[i] + reads_done[i]) % BANKS
                run_left = int(f[2])
            elif f[0] == "L":
                late = True

        if run_left:
            staged[run_bank] += 1
            run_left -= 1

        for ctx in flushes.get(t, ()):
            fill[index[ctx]] = 0

        # Rate engine. It takes the waiting Cm of the lowest context from the cycle after its
        # arrival, and the rate is in use one job later. Nominal jobs wait behind every Cm.
        ready_ctx = [ctx for ctx, (_, at) in waiting.items() if at < t]
        ready_nominal = [ctx for ctx, at in nominal_due.items() if at < t]
        if t >= engine_free and ready_ctx:
            ctx = min(ready_ctx)
            cm, at = waiting.pop(ctx)
            # Across a failure of the copy the spacing is no period
            if restart.get(ctx):
                est.restart(ctx, at)
                restart[ctx] = failed.get(ctx, False)
            else:
                est.update(ctx, at)
            # Below half the nominal Cm, the last rate stays. A rate that arrived after the
            # restart also drops the nominal job still waiting.
            if 2 * cm >= ctxs[index[ctx]].table_cm:
                rates_due.append((t + ENGINE_CYCLES, index[ctx], cm / est.period))
                if ctx not in stale:
                    nominal_due.pop(ctx, None)
            stale.discard(ctx)
            engine_free = t + ENGINE_CYCLES
        elif t >= engine_free and ready_nominal:
            ctx = min(ready_nominal)
            del nominal_due[ctx]
            rates_due.append((t + ENGINE_CYCLES, index[ctx],
                              ctxs[index[ctx]].table_cm / est.period))
            engine_free = t + ENGINE_CYCLES
        while rates_due and rates_due[0][0] == t:
            _, i, value = rates_due.pop(0)
            rate_ff[i] = value

        # Scheduler stages, on the state at the start of the cycle. The candidate goes when it
        # lags by a word and has one, else the alternative on the same terms, whatever writes
        # the buffer has staged.
        def head(i):
            return (ids[i] + reads_done[i]) % BANKS

        def can_send(i):
            return i >= 0 and running[i] and lag[i] >= 1 and avail[i] >= 1

        commit = -1
        if credit > 0:
            if can_send(cand):
                commit = cand
            elif can_send(alt):
                commit = alt
        half_best = [(-1, -1), (-1, -1)]
        for i, spare, k in group_best:
            if i == cand:
                if not spare:
                    continue
                k = max(k - KEY_WORD, 0)
            h = (ids[i] >> 3) & 1
            b = half_best[h]
            if k > b[1] or (k == b[1] and ids[i] < ids[b[0]]):
                half_best[h] = (i, k)
        even, odd = half_best
        if odd[0] >= 0 and (even[0] < 0 or odd[1] > even[1]
                            or (odd[1] == even[1] and ids[odd[0]] < ids[even[0]])):
            best, second = odd, even
        else:
            best, second = even, odd
        # Stage A takes every context whose priority reaches one word, corrected for the pick
        # committed in this cycle
        groups = {}
        for i in range(m):
            if not running[i]:
                continue
            k = key[i]
            h = 3 if avail[i] >= 3 else avail[i]
            if i == commit:
                k = max(k - KEY_WORD, 0)
                h -= 1
            if k < KEY_WORD or h < 1:
                continue
            # A tie goes to the lower context number, not to the earlier one in the list
            g = ids[i] >> 3
            if g not in groups or k > groups[g][2] or (k == groups[g][2]
                                                       and ids[i] < ids[groups[g][0]]):
                groups[g] = (i, k >= 2 * KEY_WORD and h >= 2, k)
        group_best = [groups[g] for g in sorted(groups)]
        cand = best[0]
        alt = second[0]

        # The read chosen in the last cycle reaches the buffer, which refuses it when the bank
        # under the head holds two staged writes. A late refusal in the stimulus has both ports
        # write that bank now.
        accepted = -1
        refused = -1
        if request >= 0:
            bank = head(request)
            if late:
                staged[bank] += REFUSE_COUNT
            if staged[bank] >= REFUSE_COUNT:
                refused = request
                flight[0] = -2
            else:
                accepted = request
                ram_read[RAM_READ_LAG] |= 1 << bank
        if t >= window_start:
            for b in range(BANKS):
                busy[b] += staged[b] > 0
            reads_seen += request >= 0
            reads_refused += refused >= 0
            ready_low += not ready or drop

        # Egress output
        if out and ready and not drop:
            sent = out.pop(0)
            count[sent] += 1
            credit += 1
            if t >= window_start:
                after = count[sent] - ctxs[sent].rate * t
                low[sent] = min(low[sent], after - 1)
                high[sent] = max(high[sent], after)
        done = flight.pop()
        if done >= 0:
            out.append(done)
        elif done == -2:
            credit += 1
        flight.insert(0, commit)
        if commit >= 0:
            credit -= 1

        # Loop update, with the refusal of the read committed two cycles ago
        if refund >= 0:
            reads[REFUSE_LAG - 1] = -1
        pending = [0] * m
        for r in reads:
            if r >= 0:
                pending[r] += 1
        for i in range(m):
            if running[i]:
                # Priority of the next cycle: credit four cycles ahead, in quarter words
                base = min(min(max(math.floor(lag[i] * 4), 0), 255)
                           + math.floor(rate[i] * 4 * HORIZON), 255)
                if commit == i and refund != i:
                    base = max(base - KEY_WORD, 0)
                elif refund == i and commit != i:
                    base = min(base + KEY_WORD, 255)
                key[i] = base
                owed = max(math.floor(lag[i]) - LAG_RIPPLE, 0)
                new_rate = min(max(rate_ff[i] + (avail[i] - target[i] - owed) * KP, 0.0), 1.0)
                lag[i] += rate[i] - (1 if commit == i else 0) + (1 if refund == i else 0)
                if avail[i] == 0 and pending[i] == 0 and lag[i] >= UNDERFLOW_WORDS:
                    running[i] = False
                    lag[i] = 0.0
                    underflows.append((t, ids[i]))
            else:
                key[i] = 0
                new_rate = 0.0
                if avail[i] >= target[i] and t >= hold[i]:
                    running[i] = True
                    lag[i] = 0.0
            rate[i] = new_rate
            avail[i] = max(fill[i] - pending[i] - (1 if commit == i else 0), 0)
        reads = [commit] + reads[:-1]
        # The buffer counts an accepted read in its fill one cycle after it takes the read
        if counted >= 0:
            fill[counted] = max(fill[counted] - 1, 0)
        counted = accepted
        if accepted >= 0:
            reads_done[accepted] += 1
        request = commit
        refund = refused

        if t + 1 >= next_sample:
            samples.append((t + 1, list(count)))
            trace.append((t + 1, list(fill), lag_now))
            next_sample += FRAME_CYCLES
    for i, c in enumerate(ctxs):
        low[i] = min(low[i], count[i] - c.rate * cycles)
        high[i] = max(high[i], count[i] - c.rate * cycles)
    spread = [(high[i] - low[i]) / 2 for i in range(m)]
    window = max(cycles - window_start, 1)
    shares = ([100.0 * n / window for n in busy], 100.0 * reads_refused / max(reads_seen, 1),
              100.0 * ready_low / window)
    return samples, underflows, trace, cases, spread, shares


def main():
    ap = argparse.ArgumentParser()
    ap.add_argument("scenario")
    ap.add_argument("outdir")
    ap.add_argument("--seed", type=int, default=1)
    args = ap.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.outdir, exist_ok=True)
    ctxs, opts = scenario(args.scenario, rng)
    if opts["seed"] is not None:
        rng.seed(opts["seed"])
    lines, cycles = write_stimulus(os.path.join(args.outdir, "stim.txt"), ctxs, opts, rng)
    if not opts["measure"]:
        for name in ("expect.txt", "underflow.txt", "trace.txt", "cases.txt"):
            open(os.path.join(args.outdir, name), "w").close()
        return
    settle = opts["settle"] if opts["ideal_from"] is None else opts["ideal_from"]
    samples, underflows, trace, cases, spread, shares = run_model(
        lines, cycles, ctxs, round(settle * FRAME_CYCLES))
    # Restart cases that the scenario sets out to reach, for the bench to find in the pacer
    with open(os.path.join(args.outdir, "cases.txt"), "w") as f:
        if opts["cases"]:
            f.write("%d %d\n" % tuple(cases))
    # Fill and phase error (lag, in words) of each context at every frame, for the transient
    with open(os.path.join(args.outdir, "trace.txt"), "w") as f:
        if opts["trace"]:
            for t, fill, lag in trace:
                f.write("%d %s\n" % (t, " ".join("%d %.6f" % (fill[i], lag[i])
                                                  for i in range(len(ctxs)))))
    with open(os.path.join(args.outdir, "underflow.txt"), "w") as f:
        for t, ctx in underflows:
            f.write("%d %d\n" % (t, ctx))
    with open(os.path.join(args.outdir, "expect.txt"), "w") as f:
        for t, count in samples:
            f.write("%d %s\n" % (t, " ".join(str(v) for v in count)))
    worst = max([(spread[i], c.ctx) for i, c in enumerate(ctxs) if c.steady], default=(0.0, -1))
    print("model worst deviation from the ideal clock at every word after %d frames: "
          "%.3f words (context %d)" % (settle, worst[0], worst[1]))
    print("model underflows: %d" % len(underflows))
    busy, refused, ready_low = shares
    print("model banks busy in %.2f%% of cycles (%s), %.2f%% of reads refused, TREADY low in "
          "%.2f%% of cycles, from frame %d" % (sum(busy) / len(busy),
                                               " ".join("%.2f" % v for v in busy), refused,
                                               ready_low, settle))


if __name__ == "__main__":
    main()
