#!/usr/bin/env python3
"""Write RS(255,239) codewords from reedsolo, one byte per line in hex."""
import random
import sys

from reedsolo import RSCodec

codec = RSCodec(16, nsize=255, fcr=0, prim=0x11D, generator=2)
rng = random.Random(7)
with open(sys.argv[1], "w") as out:
    for _ in range(int(sys.argv[2]) if len(sys.argv) > 2 else 8):
        message = bytes(rng.randrange(256) for _ in range(239))
        for byte in codec.encode(message):
            out.write(f"{byte:02x}\n")
