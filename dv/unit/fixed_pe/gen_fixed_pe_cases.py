#!/usr/bin/env python3
"""Case generator for the fixed-level compare engine testbench.

Draws sorted bound sets of both families, encodes them with the builder's node encoder and
writes keys at, just below and just above every bound plus random keys of the node's range.
Expected branches and equality flags come from the full bound values, never from the encoding.

    gen_fixed_pe_cases.py [--seed N] [--nodes N] [--out DIR]
"""

import argparse
import bisect
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "builder"))

import node_codec as codec  # noqa: E402

KIND_LOOKUP = 1
KIND_TOKEN_LOW = 2
KIND_TOKEN_HIGH = 3
LEVEL_NONE = 15
LEVEL_SPARE_FIRST = 6

# Record layouts, most significant field first; they match the testbench structs
NODE_RECORD = [
    ("node", codec.FIXED_NODE_WIDTH),
    ("leaf_ext", codec.LEAF_EXT_WIDTH),
    ("length", codec.LENGTH_WORD_WIDTH),
    ("pointer", codec.POINTER_WORD_WIDTH),
]

KEY_RECORD = [
    ("node_index", 16),
    ("key", 128),
    ("kind", 3),
    ("match_len", 8),
    ("match_action", 20),
    ("action_valid", 1),
    ("action_error", 1),
    ("action_value", 20),
    ("node_error", 1),
    ("child_error", 1),
    ("exp_branch", 5),
    ("exp_eq", 28),
    ("exp_length", 8),
    ("exp_win", 1),
    ("exp_child_addr", 20),
    ("exp_action_addr", 23),
    ("exp_leaf_level", 4),
    ("exp_leaf_addr", 20),
]


def pack_record(layout, values):
    word = 0
    for name, width in layout:
        value = values[name]
        if value < 0 or value >> width:
            raise ValueError(f"{name} = {value} does not fit {width} bits")
        word = (word << width) | value
    return word


def record_hex(layout, values):
    width = sum(w for _, w in layout)
    return f"{pack_record(layout, values):0{(width + 3) // 4}x}"


def draw_range(rng, width):
    """A node range [lo, hi) in the family's own width."""
    style = rng.randrange(5)
    if style == 0:
        return 0, 1 << width
    span_bits = rng.randrange(6, width + 1)
    base = rng.randrange(0, 1 << width) >> span_bits << span_bits
    lo = base
    hi = base + (1 << span_bits)
    if style >= 3:
        # a range that does not start or end on a power of two
        quarter = 1 << (span_bits - 2)
        lo += rng.randrange(0, quarter)
        hi -= rng.randrange(0, quarter)
    return lo, hi


def draw_bounds(rng, width, lo, hi):
    """Distinct values strictly inside (lo, hi), in one of several shapes."""
    span = hi - lo
    shape = rng.randrange(6)
    count = rng.choice([1, 2, 3, 5, 8, 13, 20, 28]) if shape != 5 else 2
    tail_bits = rng.randrange(1, 20)
    tail = rng.randrange(1, 1 << tail_bits)
    values = set()
    attempts = 0
    while len(values) < count and attempts < 400:
        attempts += 1
        if shape == 0:
            # separators: few significant bits
            zeros = rng.randrange(max(0, span.bit_length() - 9), span.bit_length())
            value = (rng.randrange(lo + 1, hi) >> zeros) << zeros
        elif shape == 1:
            # route bounds: any alignment
            zeros = rng.randrange(0, width)
            value = (rng.randrange(lo + 1, hi) >> zeros) << zeros
        elif shape == 2:
            # a common tail below aligned high bits, for the shared suffix
            value = ((rng.randrange(lo + 1, hi) >> tail_bits) << tail_bits) | tail
        elif shape == 3:
            # mix of tailed and plain values
            high = (rng.randrange(lo + 1, hi) >> tail_bits) << tail_bits
            value = high | tail if rng.randrange(2) else high
        elif shape == 4:
            value = rng.randrange(lo + 1, hi)
        else:
            # wide parts across the whole key
            value = rng.randrange(lo + 1, hi)
        if lo < value < hi:
            values.add(value)
    return sorted(values)


def wide_node(rng):
    """One IPv6 bound of 15 or 16 part bytes, which the encoder never picks, laid out by hand."""
    part_bytes = rng.choice([15, 16])
    bound = rng.randrange(1, 1 << (8 * part_bytes)) << (codec.KEY_WIDTH - 8 * part_bytes)
    lanes = [0] * codec.LANES
    for byte in range(part_bytes):
        lanes[byte] = (bound >> (codec.KEY_WIDTH - 8 * (byte + 1))) & 0xFF
    fields = {
        "lane": codec.pack_array(lanes, codec.LANE_WIDTH),
        "shared": 0,
        "count": 1,
        "part_bytes_m1": part_bytes - 1,
        "window_top": codec.KEY_WIDTH,
        "align": 0,
        "prefix_len": 0,
        "suffix_len": 0,
        "suffix_shared": 0,
        "child_base": 0,
        "action_base": 0,
    }
    return 0, 0, 1 << codec.KEY_WIDTH, [bound], fields


def draw_node(rng):
    """Returns (family scale, lo, hi, bounds, fields) in the 128-bit key layout."""
    if rng.randrange(25) == 0:
        return wide_node(rng)
    while True:
        family = rng.randrange(2)
        width = codec.FAMILY_WIDTH[family]
        scale = codec.KEY_WIDTH - width
        lo, hi = draw_range(rng, width)
        if hi - lo < 4:
            continue
        bounds = draw_bounds(rng, width, lo, hi)
        while bounds:
            fields = codec.fit_node([b << scale for b in bounds], lo << scale, hi << scale)
            if fields is not None:
                return scale, lo << scale, hi << scale, [b << scale for b in bounds], fields
            # drop bounds until the node fits the lanes
            bounds = sorted(rng.sample(bounds, len(bounds) - 1))
        if rng.randrange(8) == 0:
            fields = codec.fit_node([], lo << scale, hi << scale)
            return scale, lo << scale, hi << scale, [], fields


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--nodes", type=int, default=160)
    parser.add_argument("--out", default=os.path.join(ROOT, "dv", "tests", "cases"))
    args = parser.parse_args()
    rng = random.Random(args.seed)

    header = f"// generated by dv/unit/fixed_pe/gen_fixed_pe_cases.py --seed {args.seed} --nodes {args.nodes}"
    node_lines = [header]
    key_lines = [header]
    group_counts = {}

    for node_index in range(args.nodes):
        scale, lo, hi, bounds, fields = draw_node(rng)
        k = len(bounds)
        group_counts[fields["part_bytes_m1"] + 1] = group_counts.get(fields["part_bytes_m1"] + 1, 0) + 1

        # Control fields and child words are random; wrap-around of the base adds is exercised too
        fields = dict(fields)
        fields["child_base"] = rng.randrange(1 << codec.NODE_ADDR_WIDTH)
        fields["action_base"] = rng.randrange(1 << codec.ACTION_ADDR_WIDTH)
        node_word = codec.encode_node(fields)
        t = fields["window_top"]
        khigh = (lo >> t) << t if t < codec.KEY_WIDTH else 0
        if codec.bound_values(fields, khigh) != bounds:
            raise SystemExit(f"node {node_index}: encoder does not hold the drawn bounds")

        blocks = [rng.randrange(1 << codec.SPARE_BLOCK_WIDTH) for _ in range(4)]
        occupancy = [rng.randrange(256) for _ in range(4)]
        lengths = [rng.randrange(256) for _ in range(codec.MAX_CHILDREN)]
        slots = [rng.randrange(32) for _ in range(codec.MAX_CHILDREN)]
        node_lines.append(
            record_hex(
                NODE_RECORD,
                {
                    "node": node_word,
                    "leaf_ext": codec.encode_leaf_ext(blocks, occupancy),
                    "length": codec.encode_length_word(lengths),
                    "pointer": codec.encode_pointer_word(slots),
                },
            )
        )

        # Keys at and around every bound, the range ends and random keys inside
        step = 1 << scale
        keys = {lo, hi - step}
        for bound in bounds:
            for delta in (-1, 0, 1):
                key = bound + delta * step
                if lo <= key < hi:
                    keys.add(key)
        for _ in range(4):
            keys.add(rng.randrange(lo >> scale, hi >> scale) << scale)

        for key in sorted(keys):
            branch = bisect.bisect_right(bounds, key)
            eq = sum(1 << i for i, bound in enumerate(bounds) if key == bound)
            kind = rng.choice([KIND_LOOKUP, KIND_TOKEN_LOW, KIND_TOKEN_HIGH, KIND_TOKEN_LOW])
            match_len = rng.choice([0, 0, rng.randrange(256), lengths[branch]])
            match_action = rng.randrange(1 << codec.ACTION_WIDTH)
            action_valid = int(rng.randrange(4) == 0)
            action_error = int(rng.randrange(16) == 0)
            action_value = rng.randrange(1 << codec.ACTION_WIDTH)
            node_error = int(rng.randrange(32) == 0)
            child_error = int(rng.randrange(32) == 0)
            error = node_error or child_error
            win = int(not error and lengths[branch] > match_len)
            occupied = (occupancy[branch // 8] >> (branch % 8)) & 1
            key_lines.append(
                record_hex(
                    KEY_RECORD,
                    {
                        "node_index": node_index,
                        "key": key,
                        "kind": kind,
                        "match_len": match_len,
                        "match_action": match_action,
                        "action_valid": action_valid,
                        "action_error": action_error,
                        "action_value": action_value,
                        "node_error": node_error,
                        "child_error": child_error,
                        "exp_branch": branch,
                        "exp_eq": eq,
                        "exp_length": lengths[branch],
                        "exp_win": win,
                        "exp_child_addr": (fields["child_base"] + branch) % (1 << codec.NODE_ADDR_WIDTH),
                        "exp_action_addr": (fields["action_base"] + slots[branch])
                        % (1 << codec.ACTION_ADDR_WIDTH),
                        "exp_leaf_level": LEVEL_SPARE_FIRST if occupied else LEVEL_NONE,
                        "exp_leaf_addr": blocks[branch // 8] * 8 + branch % 8,
                    },
                )
            )

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "fixed_pe_nodes.hex"), "w") as handle:
        handle.write("\n".join(node_lines) + "\n")
    with open(os.path.join(args.out, "fixed_pe_keys.hex"), "w") as handle:
        handle.write("\n".join(key_lines) + "\n")
    parts = ", ".join(f"g={g}: {n}" for g, n in sorted(group_counts.items()))
    print(f"{args.nodes} nodes, {len(key_lines) - 1} keys ({parts})")


if __name__ == "__main__":
    main()
