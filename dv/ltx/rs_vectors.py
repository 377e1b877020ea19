#!/usr/bin/env python3
import random
import sys

import reedsolo

CODEWORDS = 64


def main():
    codec = reedsolo.RSCodec(16, nsize=255, fcr=0, prim=0x11D, generator=2)
    rng = random.Random(709)
    messages = [bytes(239), bytes([0xFF] * 239), bytes([1] + [0] * 238), bytes([0] * 238 + [1])]
    while len(messages) < CODEWORDS:
        messages.append(bytes(rng.randrange(256) for _ in range(239)))
    with open(sys.argv[1], "w", encoding="ascii") as out:
        for message in messages:
            out.write(" ".join(f"{b:02x}" for b in codec.encode(message)) + "\n")


if __name__ == "__main__":
    main()
