#!/usr/bin/env python3
"""Synthetic route tables on fixed seeds, and the route file reader and writer."""

import argparse
import bisect
import itertools
import random
import sys

from node_codec import ACT_DROP, ACT_ECMP, ACT_NEXT_HOP, ACT_TRAP, FAMILY_WIDTH, encode_action

FAMILY_CODE = {0: 4, 1: 6}
FAMILY_OF_CODE = {4: 0, 6: 1}

# Length shares in percent of a global BGP table, rounded from the public
# per-length counts that route collectors publish (IPv4 around 2023: /24 about
# 60 %, /22 and /23 about 10 % each, /16 and /19../21 a few percent each). The
# few routes longer than /24 stand for internal and customer routes.
IPV4_LENGTHS = {
    8: 0.002, 9: 0.002, 10: 0.006, 11: 0.016, 12: 0.05, 13: 0.1, 14: 0.2, 15: 0.35,
    16: 1.4, 17: 0.8, 18: 1.4, 19: 2.5, 20: 4.2, 21: 4.5, 22: 10.5, 23: 9.5, 24: 61.5,
    25: 0.15, 26: 0.15, 27: 0.1, 28: 0.1, 29: 0.1, 30: 0.1, 32: 0.2,
}

# IPv6 around 2023: /48 close to half the table, /32 about an eighth, then /44,
# /40, /36 and /29 (RIR allocation sizes) and a thin spread of other lengths.
IPV6_LENGTHS = {
    19: 0.05, 20: 0.1, 22: 0.1, 24: 0.2, 28: 1.0, 29: 4.0, 30: 0.6, 31: 0.4, 32: 12.0,
    33: 1.2, 34: 1.0, 35: 0.8, 36: 4.0, 37: 0.5, 38: 1.0, 39: 0.5, 40: 6.0, 41: 0.5,
    42: 2.0, 43: 0.6, 44: 7.0, 45: 1.5, 46: 3.0, 47: 3.0, 48: 45.0, 52: 0.3, 56: 1.0,
    60: 0.2, 64: 1.0, 128: 0.2,
}

# Sizes of the provider blocks that routes cluster in
IPV4_BLOCK_LENGTHS = {10: 1, 11: 2, 12: 4, 13: 6, 14: 8, 15: 8, 16: 10, 17: 6, 18: 6, 19: 5, 20: 4}
IPV6_BLOCK_LENGTHS = {19: 1, 20: 1, 22: 1, 23: 1, 26: 2, 28: 4, 29: 10, 30: 3, 31: 2, 32: 12}

# Unicast space handed out by the registries: IPv4 first octets, IPv6 /12s
IPV4_OCTETS = [octet for octet in range(1, 224) if octet not in (10, 127)]
IPV6_REGIONS = [0x200, 0x240, 0x260, 0x280, 0x2A0, 0x2C0]


class Route:
    __slots__ = ("vrf", "family", "addr", "length", "action")

    def __init__(self, vrf, family, addr, length, action):
        self.vrf = vrf
        self.family = family
        self.addr = addr
        self.length = length
        self.action = action

    def low(self):
        return self.addr

    def high(self):
        return self.addr + (1 << (128 - self.length))

    def key(self):
        return (self.vrf, self.family, self.addr, self.length)


def prefix_mask(length):
    return ((1 << length) - 1) << (128 - length)


def make_route(vrf, family, addr, length, action):
    """Route with addr in the 128-bit key layout, bits below the length cleared."""
    if length > FAMILY_WIDTH[family]:
        raise ValueError(f"length {length} too long for family {family}")
    return Route(vrf, family, addr & prefix_mask(length), length, action)


class ActionDraw:
    def __init__(self, rng, next_hops, ecmp_groups, mix):
        self.rng = rng
        self.next_hops = next_hops
        self.ecmp_groups = ecmp_groups
        weights = list(mix)
        if next_hops == 0:
            weights[0] = 0
        if ecmp_groups == 0:
            weights[1] = 0
        self.cumulative = list(itertools.accumulate(weights))

    def draw(self):
        pick = bisect.bisect_right(self.cumulative, self.rng.random() * self.cumulative[-1])
        if pick == 0:
            return encode_action(ACT_NEXT_HOP, self.rng.randrange(self.next_hops))
        if pick == 1:
            return encode_action(ACT_ECMP, self.rng.randrange(self.ecmp_groups))
        if pick == 2:
            return encode_action(ACT_DROP, 0)
        return encode_action(ACT_TRAP, 0)


def _cumulative(table):
    keys = sorted(table)
    return keys, list(itertools.accumulate(table[k] for k in keys))


def _pick(rng, keys, cumulative):
    return keys[bisect.bisect_right(cumulative, rng.random() * cumulative[-1])]


def _blocks(rng, family, count):
    """Provider blocks as (addr, length) in the key layout, largest weight first."""
    keys, cumulative = _cumulative(IPV4_BLOCK_LENGTHS if family == 0 else IPV6_BLOCK_LENGTHS)
    blocks = []
    for _ in range(count):
        length = _pick(rng, keys, cumulative)
        if family == 0:
            region = rng.choice(IPV4_OCTETS) << 120
            addr = region | (rng.getrandbits(24) << 96)
        else:
            region = rng.choice(IPV6_REGIONS) << 116
            addr = region | rng.getrandbits(116)
        blocks.append((addr & prefix_mask(length), length))
    return blocks


def generate(family, count, vrfs, style, seed, next_hops=256, ecmp_groups=16, mix=(80, 15, 3, 2)):
    """count distinct routes of one family spread over vrfs VRFs (0..vrfs-1)."""
    width = FAMILY_WIDTH[family]
    rng = random.Random(f"{seed}:{family}:{style}:{vrfs}:{count}")
    actions = ActionDraw(rng, next_hops, ecmp_groups, mix)
    seen = set()
    routes = []

    if style == "skewed":
        lengths, length_weights = _cumulative(IPV4_LENGTHS if family == 0 else IPV6_LENGTHS)
        blocks = _blocks(rng, family, max(4, count // 40))
        block_weights = list(itertools.accumulate(1.0 / (n + 1) ** 0.8 for n in range(len(blocks))))
    elif style != "uniform":
        raise ValueError(f"unknown style {style}")

    attempts = 0
    while len(routes) < count:
        attempts += 1
        if attempts > 50 * count + 1000:
            raise RuntimeError("too few distinct routes for this count")
        vrf = rng.randrange(vrfs)
        if style == "uniform":
            # length uniform over (0, W], address uniform over the space
            length = rng.randint(1, width)
            addr = rng.getrandbits(width) << (128 - width)
        else:
            length = _pick(rng, lengths, length_weights)
            block_addr, block_length = blocks[
                bisect.bisect_right(block_weights, rng.random() * block_weights[-1])
            ]
            if length >= block_length:
                addr = block_addr | (rng.getrandbits(128 - block_length))
            else:
                # shorter than the block: anywhere in the block's registry region
                region = 8 if family == 0 else 12
                addr = (block_addr & prefix_mask(region)) | rng.getrandbits(128 - region)
        addr &= prefix_mask(length)
        key = (vrf, addr, length)
        if key in seen:
            continue
        seen.add(key)
        routes.append(Route(vrf, family, addr, length, actions.draw()))
    return routes


def format_route(route):
    return (
        f"{route.vrf} {FAMILY_CODE[route.family]} {route.addr:032x} {route.length} "
        f"{route.action:05x}"
    )


def write_routes(path, routes, header):
    with open(path, "w") as out:
        for line in header:
            out.write(f"# {line}\n")
        out.write("# vrf family addr len action\n")
        for route in routes:
            out.write(format_route(route) + "\n")


def read_routes(path):
    routes = []
    with open(path) as source:
        for line in source:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            vrf, family, addr, length, action = line.split()
            routes.append(
                make_route(int(vrf), FAMILY_OF_CODE[int(family)], int(addr, 16), int(length), int(action, 16))
            )
    return routes


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--ipv4", type=int, default=0, help="IPv4 route count")
    parser.add_argument("--ipv6", type=int, default=0, help="IPv6 route count")
    parser.add_argument("--vrfs", type=int, default=1)
    parser.add_argument("--style", choices=("skewed", "uniform"), default="skewed")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--next-hops", type=int, default=256)
    parser.add_argument("--ecmp-groups", type=int, default=16)
    parser.add_argument("--mix", default="80,15,3,2", help="next hop, ECMP, drop, trap weights")
    parser.add_argument("--out", required=True)
    args = parser.parse_args(argv)

    mix = tuple(float(x) for x in args.mix.split(","))
    routes = []
    for family, count in ((0, args.ipv4), (1, args.ipv6)):
        if count:
            routes += generate(
                family, count, args.vrfs, args.style, args.seed, args.next_hops, args.ecmp_groups, mix
            )
    routes.sort(key=Route.key)
    command = "python3 dv/builder/routes.py " + " ".join(argv if argv is not None else sys.argv[1:])
    write_routes(args.out, routes, [f"generated by routes.py: {command}"])


if __name__ == "__main__":
    main()
