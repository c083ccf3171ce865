#!/usr/bin/env python3
"""Print the SHA-256 constant tables of rpe_sha256_core.

The values are the first 32 bits of the fractional parts of the cube roots
(round constants) and square roots (initial hash value) of the first primes,
as FIPS 180-4 defines them in sections 4.2.2 and 5.3.3.
"""

def primes(count):
    found = []
    candidate = 2
    while len(found) < count:
        if all(candidate % p for p in found):
            found.append(candidate)
        candidate += 1
    return found


def root_bits(value, degree):
    # integer root of value * 2^(32 * degree), fractional part kept to 32 bits
    scaled = value << (32 * degree)
    low, high = 0, 1 << (32 + 8)
    while low < high:
        middle = (low + high + 1) // 2
        if middle**degree <= scaled:
            low = middle
        else:
            high = middle - 1
    return low & 0xFFFFFFFF


def table(name, size, values):
    lines = [f"  localparam logic [WORD_W-1:0] {name}[{size}] = '{{"]
    for start in range(0, len(values), 4):
        row = ", ".join(f"32'h{v >> 16:04x}_{v & 0xffff:04x}" for v in values[start:start + 4])
        comma = "," if start + 4 < len(values) else ""
        lines.append(f"      {row}{comma}")
    lines.append("  };")
    return "\n".join(lines)


def main():
    print(table("ROUND_K", "ROUNDS", [root_bits(p, 3) for p in primes(64)]))
    print(table("HASH_INIT", "HASH_WORDS", [root_bits(p, 2) for p in primes(8)]))


if __name__ == "__main__":
    main()
