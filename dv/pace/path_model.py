#!/usr/bin/env python3
# Usage: python3 dv/pace/path_model.py odu3 --ppm 100 [--gain 0.25] [--ki 0] [--feed-forward]

import argparse
import math

import numpy as np

LINE_RATE = 436.75 / 450.0  # OTU4 beats per cycle
FRAME_CYCLES = 510 / LINE_RATE
MF_CYCLES = 80 * FRAME_CYCLES
SLOT_WORDS = 477
ROW_PAYLOAD_BYTES = 3816
OTU_ROW_BYTES = 4080
OTU_FRAME_BYTES = 16320
MFAS_WORD = 358  # the multiframe byte sits in row 4 column 8
DELAY_LINE_WORDS = 479
KP = 2.0 ** -12
LAG_RIPPLE = 3
UNDERFLOW_WORDS = 4
WORDS_PER_GBIT = 364.905

NOMINAL = {"odu0": 454.00, "odu1": 911.82, "odu2": 3662.65, "odu2e": 3794.84, "odu3": 14712.68}
SLOTS = {"odu0": 1, "odu1": 2, "odu2": 8, "odu2e": 8, "odu3": 31}


def line_time(frame, word):
    """Cycle at which payload word `word` of ODU4 frame `frame` is on the line."""
    byte = 32 * np.asarray(word)
    row = byte // ROW_PAYLOAD_BYTES
    otu_byte = OTU_ROW_BYTES * row + 8 + byte % ROW_PAYLOAD_BYTES
    return (np.asarray(frame) * OTU_FRAME_BYTES + otu_byte) / 32 / LINE_RATE


def positions(slots):
    """Line times of a context's GMP positions within one multiframe, in the order sent."""
    frame = np.repeat(np.arange(80), SLOT_WORDS)
    word = np.tile(np.arange(SLOT_WORDS), 80)
    owned = np.isin((SLOT_WORDS * frame + word) % 80, slots)
    return line_time(frame[owned], word[owned])


def pick_slots(layout, count, rng):
    if isinstance(layout, list):
        return np.array(sorted(layout))
    if layout == "contiguous":
        return np.arange(count)
    if layout == "spread":
        return np.unique((np.arange(count) * 80) // count)
    return np.sort(rng.choice(80, count, replace=False))


class Mapper:
    """Cm loop of one context, decided at the JC frame of multiframe i for multiframe i+1."""

    def __init__(self, args, nominal, positions_count):
        self.nominal = nominal
        self.limit = positions_count
        self.target = 10 * args.slots
        self.gain = args.gain
        self.ki = args.ki
        self.feed_forward = args.feed_forward
        self.ais_loop = args.ais_loop
        self.carry = 0.0
        self.integral = 0.0

    def decide(self, fill, arrived_last_mf, in_data, counted):
        error = fill - self.target
        if not in_data and not self.ais_loop:
            base = self.nominal
        elif self.feed_forward and counted:
            base = arrived_last_mf + self.gain * error
        else:
            self.integral += error
            base = self.nominal + self.gain * error + self.ki * self.integral
        value = base + self.carry
        cm = min(max(math.floor(value), 0), self.limit)
        self.carry = value - math.floor(value) if 0 <= value <= self.limit else 0.0
        return cm


def run(args, rng):
    nominal = args.nominal if args.nominal else NOMINAL[args.kind]
    rate = nominal * (1 + args.ppm * 1e-6) / MF_CYCLES
    slots = pick_slots(args.layout, args.slots, rng)
    template = positions(slots)
    count = len(template)
    if args.even:
        template = (np.arange(count) + 0.5) * MF_CYCLES / count
    decide_at = line_time(slots[0], 0)
    index = np.arange(1, count + 1, dtype=np.int64)
    report_at = line_time(79, MFAS_WORD) + args.cm_wait
    delay = args.line_delay + DELAY_LINE_WORDS * FRAME_CYCLES / 478

    # CLIENT
    start = args.warm * MF_CYCLES + args.phase * FRAME_CYCLES
    window_start = start + args.settle * FRAME_CYCLES
    window_end = window_start + args.window
    mfs = int(math.ceil(window_end / MF_CYCLES)) + 1
    total = int(rate * (mfs * MF_CYCLES - start)) + 2
    arrivals = start + np.ceil(np.arange(1, total + 1) / rate) - 1

    # MAPPER AND LINE
    mapper = Mapper(args, nominal, count)
    cm = int(nominal)
    in_data = False
    reads = 0
    misses = 0
    line_words = []
    read_log = []
    reports = []
    history = []
    for mf in range(mfs):
        base = mf * MF_CYCLES
        data = (index * cm) % count < cm
        times = base + template[data]
        arrived = np.searchsorted(arrivals, times, side="right")
        if not in_data:
            ready = np.nonzero(arrived >= mapper.target)[0]
            first = ready[0] if len(ready) else len(times)
            read_times = times[first:]
            in_data = first < len(times)
            data_from = times[first] if in_data else math.inf
        else:
            read_times = times
            data_from = -math.inf
        fill_at_read = arrived[len(times) - len(read_times):] - (reads + np.arange(len(read_times)))
        if np.any(fill_at_read <= 0):
            # A read of an empty buffer is a miss, which leaves the fill as it was
            held = reads
            for t, a in zip(read_times, arrived[len(times) - len(read_times):]):
                if a - held > 0:
                    held += 1
                else:
                    misses += 1
            taken = held - reads
        else:
            taken = len(read_times)
        decide_time = base + decide_at
        before = np.searchsorted(read_times, decide_time)
        arrived_now = np.searchsorted(arrivals, decide_time, side="right")
        arrived_last = arrived_now - np.searchsorted(arrivals, decide_time - MF_CYCLES,
                                                     side="right")
        fill = arrived_now - reads - min(before, taken)
        counted = arrivals[0] <= decide_time - MF_CYCLES
        next_cm = mapper.decide(fill, arrived_last, data_from <= decide_time, counted)
        reads += taken
        line_words.append(times)
        read_log.append(read_times)
        reports.append((base + report_at + args.line_delay, next_cm, cm))
        history.append((mf, fill, cm, next_cm, data_from <= decide_time))
        cm = next_cm

    # EGRESS PACER
    words = np.ceil(np.concatenate(line_words) + delay).astype(np.int64)
    end = int(window_end) + 1
    words = words[words < end]
    arrive_count = np.bincount(words, minlength=end)
    report_cycle = {}
    for at, cm_next, cm_now in reports:
        report_cycle[int(math.ceil(at))] = cm_now if args.cm_late else cm_next
    period = MF_CYCLES * (1 + args.period_ppm * 1e-6)
    target = max(8, 8 * args.slots)
    rate_ff = nominal / period
    fill = 0
    lag = 0.0
    pace = 0.0
    running = False
    sent = 0
    underflows = 0
    low, high = math.inf, -math.inf
    egress_fill = [math.inf, -math.inf]
    read_at = np.concatenate(read_log)
    trace = []
    for t in range(end):
        fill += arrive_count[t]
        if t in report_cycle:
            rate_ff = report_cycle[t] / period
        if running:
            if lag >= 1 and fill >= 1:
                lag -= 1
                fill -= 1
                sent += 1
                if t >= window_start:
                    after = sent - rate * t
                    low = min(low, after - 1)
                    high = max(high, after)
                    egress_fill = [min(egress_fill[0], fill), max(egress_fill[1], fill)]
            owed = max(math.floor(lag) - LAG_RIPPLE, 0)
            new_pace = min(max(rate_ff + (fill - target - owed) * KP, 0.0), 1.0)
            lag += pace
            pace = new_pace
            if fill == 0 and lag >= UNDERFLOW_WORDS:
                running = False
                underflows += 1
        elif fill >= target:
            running = True
            lag = 0.0
            pace = rate_ff
        if args.trace and t >= start and (t - int(start)) % args.trace == 0:
            ingress = np.searchsorted(arrivals, t, side="right") \
                - np.searchsorted(read_at, t, side="right")
            trace.append((t, ingress, fill, sent - rate * t))
    return {"half": (high - low) / 2, "history": history, "slots": slots, "misses": misses,
            "underflows": underflows, "egress_fill": egress_fill, "start": start,
            "window": window_start, "trace": trace}


def main():
    ap = argparse.ArgumentParser(description="GMP mapper, line and egress pacer of one context")
    ap.add_argument("kind", choices=sorted(NOMINAL) + ["flex"])
    ap.add_argument("--slots", type=int, help="slot count (default from the kind)")
    ap.add_argument("--ppm", type=float, default=0.0)
    ap.add_argument("--gbits", type=float, default=24.0, help="ODUflex rate")
    ap.add_argument("--layout", choices=["random", "contiguous", "spread"], default="random")
    ap.add_argument("--slot-list", help="the context's slots, separated by commas")
    ap.add_argument("--even", action="store_true",
                    help="spread the positions evenly over the multiframe instead of the slot map")
    ap.add_argument("--seed", type=int, default=1)
    ap.add_argument("--runs", type=int, default=1, help="slot draws and client phases")
    ap.add_argument("--gain", type=float, default=0.25, help="mapper gain on the fill error")
    ap.add_argument("--ki", type=float, default=0.0, help="mapper gain on the summed error")
    ap.add_argument("--feed-forward", action="store_true",
                    help="base Cm on the words that arrived in the last multiframe")
    ap.add_argument("--ais-loop", action="store_true", help="run the Cm loop while in ODU-AIS")
    ap.add_argument("--cm-late", action="store_true",
                    help="pace on the Cm of the multiframe before the words")
    ap.add_argument("--cm-wait", type=float, default=150.0,
                    help="cycles from the multiframe byte of frame 79 to the new rate")
    ap.add_argument("--line-delay", type=float, default=60.0)
    ap.add_argument("--period-ppm", type=float, default=0.0)
    ap.add_argument("--phase", type=float, help="client start in frames after a multiframe start")
    ap.add_argument("--warm", type=int, default=2, help="multiframes of ODU-AIS before the client")
    ap.add_argument("--settle", type=float, default=200.0,
                    help="frames from the client start to the window")
    ap.add_argument("--window", type=float, default=60000.0, help="window in cycles")
    ap.add_argument("--trace", type=int, default=0,
                    help="print cycle, ingress fill, egress fill and count less rate times time "
                    "at this step")
    ap.add_argument("--quiet", action="store_true", help="print the half ranges only")
    args = ap.parse_args()
    if args.kind == "flex":
        args.nominal = args.gbits * WORDS_PER_GBIT
        if args.slots is None:
            args.slots = 20
    else:
        args.nominal = None
        if args.slots is None:
            args.slots = SLOTS[args.kind]
    if args.slot_list:
        args.layout = [int(s) for s in args.slot_list.split(",")]
        args.slots = len(args.layout)
    fixed_phase = args.phase
    halves = []
    for trial in range(args.runs):
        rng = np.random.default_rng([args.seed, trial])
        args.phase = fixed_phase if fixed_phase is not None else rng.uniform(0, 80)
        result = run(args, rng)
        halves.append(result["half"])
        if args.quiet:
            continue
        print("run %d: slots %s, client start %.1f frames into a multiframe" %
              (trial, " ".join(str(s) for s in result["slots"]), args.phase))
        print("  mf  fill  Cm in force  Cm next  loop")
        for mf, fill, cm, next_cm, loop in result["history"]:
            print("%4d %5d %12d %8d  %s" % (mf, fill, cm, next_cm, "data" if loop else "ais"))
        print("  window opens %.0f cycles after multiframe 0, egress fill %d to %d, "
              "ingress misses %d, egress underflows %d" %
              (result["window"], result["egress_fill"][0], result["egress_fill"][1],
               result["misses"], result["underflows"]))
        print("  half range %.3f words" % result["half"])
        for t, ingress, fill, deviation in result["trace"]:
            inside = result["window"] <= t < result["window"] + args.window
            print("  trace %d %d %d %.2f%s" % (t, ingress, fill, deviation,
                                                " window" if inside else ""))
    halves = np.array(halves)
    variant = "".join(" " + name for name, on in [
        ("feed-forward", args.feed_forward), ("even", args.even), ("ais-loop", args.ais_loop),
        ("cm-late", args.cm_late)] if on)
    print("%s %d slots %+g ppm gain %g ki %g%s window %.0f: half range median %.3f max %.3f, "
          "%d of %d runs above 2 words" %
          (args.kind, args.slots, args.ppm, args.gain, args.ki, variant, args.window,
           np.median(halves), halves.max(), np.count_nonzero(halves > 2.0), len(halves)))


if __name__ == "__main__":
    main()
