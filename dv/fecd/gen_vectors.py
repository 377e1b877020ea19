#!/usr/bin/env python3
import argparse
import os
import random

import reedsolo

ROWS = 4
CODEWORDS = 16
N = 255
K = 239
T = 8
BEAT_BYTES = 32
ROW_BYTES = N * CODEWORDS
BEATS = ROWS * ROW_BYTES // BEAT_BYTES

# Row file byte pair per codeword: weight, then family in bits 7:4 and status in bits 3:0
STATUS_CORRECTED = 0
STATUS_UNCORRECTABLE = 1
STATUS_OTHER_CODEWORD = 2
FAMILIES = {"random": 0, "boundary": 1, "partial": 2, "generator": 3}

BOUNDARY_POSITIONS = [0, 1, 2, 3, 126, 127, 128, 236, 237, 238, 239, 240, 241, 251, 252, 253, 254]
BOUNDARY_RUNS = [list(range(0, 8)), list(range(247, 255)), list(range(235, 243))]
BOUNDARY_FRAMES = 4


class Codec:
    def __init__(self):
        self.rs = reedsolo.RSCodec(16, nsize=N, fcr=0, prim=0x11D, generator=2)
        # Weight-17 codeword of the code and the weight-16 word with roots alpha^1..alpha^15
        self.generator = list(reedsolo.rs_generator_poly(16, fcr=0, generator=2))
        self.partial = list(reedsolo.rs_generator_poly(15, fcr=1, generator=2))
        assert len(self.generator) == 17 and all(self.generator)
        assert len(self.partial) == 16 and all(self.partial)

    def encode(self, rng):
        message = bytearray(rng.randrange(256) for _ in range(K))
        return bytearray(self.rs.encode(message))

    def reference(self, received):
        """Bounded-distance outcome of reedsolo: its correction within distance T, else unchanged."""
        try:
            decoded = bytearray(self.rs.decode(bytearray(received))[1])
        except reedsolo.ReedSolomonError:
            return bytearray(received), True
        if sum(1 for a, b in zip(decoded, received) if a != b) > T:
            return bytearray(received), True
        return decoded, False


def scaled_word(word, shift, scale):
    out = [0] * N
    for i, c in enumerate(word):
        out[shift + i] = reedsolo.gf_mul(c, scale)
    return out


def error_pattern(codec, rng, kind, weight):
    """Return a list of (position, xor value)."""
    if kind == "random":
        return [(p, rng.randrange(1, 256)) for p in rng.sample(range(N), weight)]
    if kind == "boundary":
        if weight == T and rng.random() < 0.5:
            positions = rng.choice(BOUNDARY_RUNS)
        else:
            positions = rng.sample(BOUNDARY_POSITIONS, weight)
        return [(p, rng.randrange(1, 256)) for p in positions]
    if kind in ("partial", "generator"):
        word = codec.partial if kind == "partial" else codec.generator
        shift = rng.randrange(0, N - len(word) + 1)
        full = scaled_word(word, shift, rng.randrange(1, 256))
        support = [p for p in range(N) if full[p]]
        return [(p, full[p]) for p in rng.sample(support, weight)]
    raise ValueError(kind)


def plan_codeword(rng, suite, slot, correct_frames):
    """Pick the error class and weight of one codeword."""
    frame = slot // (ROWS * CODEWORDS)
    if suite == "ci" and frame < correct_frames:
        if frame < BOUNDARY_FRAMES:
            return "boundary", slot % (T + 1)
        return "random", rng.randint(0, T)
    if suite == "ci":
        choice = rng.random()
        if choice < 0.15:
            return "partial", 9
        if choice < 0.30:
            return "generator", rng.randint(9, 16)
        if choice < 0.85:
            return "random", rng.randint(9, 16)
        return "random", rng.randint(0, T)
    if suite == "soak":
        choice = rng.random()
        if choice < 0.05:
            return "partial", 9
        if choice < 0.10:
            return "generator", rng.randint(9, 16)
        if choice < 0.30:
            return "random", rng.randint(9, 16)
        if choice < 0.40:
            return "boundary", rng.randint(0, T)
        return "random", rng.randint(0, T)
    raise ValueError(suite)


def frame_beats(frame_bytes):
    return [frame_bytes[BEAT_BYTES * b:BEAT_BYTES * (b + 1)].hex() for b in range(BEATS)]


def build(suite, frames, correct_frames, seed, out_dir):
    rng = random.Random(seed)
    codec = Codec()
    os.makedirs(out_dir, exist_ok=True)
    tally = {}
    slot = 0
    with open(os.path.join(out_dir, "beats.hex"), "w") as beats_file, \
            open(os.path.join(out_dir, "rows.hex"), "w") as rows_file:
        rows_file.write(f"{frames:x}\n")
        for _ in range(frames):
            received_frame = bytearray(ROWS * ROW_BYTES)
            expected_frame = bytearray(ROWS * ROW_BYTES)
            for row in range(ROWS):
                meta = bytearray()
                for k in range(CODEWORDS):
                    kind, weight = plan_codeword(rng, suite, slot, correct_frames)
                    slot += 1
                    codeword = codec.encode(rng)
                    received = bytearray(codeword)
                    for position, value in error_pattern(codec, rng, kind, weight):
                        received[position] ^= value
                    expected, failed = codec.reference(received)
                    if failed:
                        status = STATUS_UNCORRECTABLE
                    elif expected == codeword:
                        status = STATUS_CORRECTED
                    else:
                        status = STATUS_OTHER_CODEWORD
                    if weight <= T:
                        assert status == STATUS_CORRECTED, (kind, weight)
                    tally[(weight, status)] = tally.get((weight, status), 0) + 1
                    meta += bytes([weight, FAMILIES[kind] << 4 | status])
                    # Column c of the row belongs to codeword (c-1) mod 16, in column order
                    base = row * ROW_BYTES + k
                    for position in range(N):
                        received_frame[base + CODEWORDS * position] = received[position]
                        expected_frame[base + CODEWORDS * position] = expected[position]
                rows_file.write(meta.hex() + "\n")
            for rx, ex in zip(frame_beats(received_frame), frame_beats(expected_frame)):
                beats_file.write(f"{rx} {ex}\n")
    for (weight, status), count in sorted(tally.items()):
        print(f"vectors weight {weight} status {status}: {count} codewords")


def main():
    parser = argparse.ArgumentParser(description="RS(255,239) test frames for the am_fecd testbench")
    parser.add_argument("--suite", choices=["ci", "soak"], required=True)
    parser.add_argument("--frames", type=int, required=True)
    parser.add_argument("--correct-frames", type=int, default=0,
                        help="leading frames with at most 8 errors per codeword (suite ci)")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--out", required=True)
    args = parser.parse_args()
    build(args.suite, args.frames, args.correct_frames, args.seed, args.out)


if __name__ == "__main__":
    main()
