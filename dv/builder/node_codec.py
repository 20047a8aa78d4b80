"""Table word encoders and decoders, and the fixed-node reference compare.

Every word is a plain Python int with bit 0 as the packed struct's last field.

Fixed node (fixed_node_t):
    node_fits(bounds, lo, hi) -> bool, the same choice without building the word
    fit_node(bounds, lo, hi) -> dict or None
        Chooses window_top, align, prefix_len, part_bytes_m1 and suffix_len for the
        sorted full-width bounds (128-bit key layout) of a node whose keys lie in
        [lo, hi), and returns the node fields (child_base = action_base = 0), or None
        when the bounds do not fit the 28 lanes. The fields it picks keep
        prefix_len + 8 * g + suffix_len <= 128, and unused lanes and
        suffix_shared bits are zero.
    encode_node(fields) -> int, decode_node(word) -> dict
    node_branch(word, key) -> (branch, eq_flags)
        The compare of one node on a 128-bit key, computed from the fields alone.
    bound_values(fields, khigh) -> list of int
        The full bound values a node holds, given the key bits above window_top.

Other words (encode_* takes keyword fields, decode_* returns a dict):
    leaf_ext, leaf_word(node, ext) for level 5, length_word(lengths),
    pointer_word(slots), root_entry, spare_node, spare_owner, action(kind, value).

Widths come from rtl/arl_pkg.sv and are repeated in FIELDS below.
"""

KEY_WIDTH = 128
LANES = 28
LANE_WIDTH = 8
MAX_BOUNDS = 28
MAX_CHILDREN = 29
SHARED_WIDTH = 32
ALIGN_WIDTH = 32
MAX_PART_BYTES = 16
LEN_WIDTH = 8
SLOT_WIDTH = 5
ACTION_WIDTH = 20
NODE_ADDR_WIDTH = 20
ACTION_ADDR_WIDTH = 23
LEVEL_ID_WIDTH = 4
SPARE_BLOCK_WIDTH = 13
LEAF_SPARE_POINTERS = 4
SPARE_BLOCK_NODES = 8
TABLE_WRITE_DATA_WIDTH = 512
ECC_GRANULE = 64
ECC_CHECK = 8

ACT_NEXT_HOP = 0
ACT_ECMP = 1
ACT_DROP = 2
ACT_TRAP = 3

FAMILY_IPV4 = 0
FAMILY_IPV6 = 1
FAMILY_WIDTH = {FAMILY_IPV4: 32, FAMILY_IPV6: 128}

MASK128 = (1 << KEY_WIDTH) - 1

# Struct layouts, most significant field first
FIELDS = {
    "fixed_node": [
        ("lane", LANES * LANE_WIDTH),
        ("shared", SHARED_WIDTH),
        ("count", 5),
        ("part_bytes_m1", 4),
        ("window_top", 8),
        ("align", ALIGN_WIDTH),
        ("prefix_len", 6),
        ("suffix_len", 6),
        ("suffix_shared", MAX_BOUNDS),
        ("child_base", NODE_ADDR_WIDTH),
        ("action_base", ACTION_ADDR_WIDTH),
    ],
    "leaf_ext": [
        ("spare_block", LEAF_SPARE_POINTERS * SPARE_BLOCK_WIDTH),
        ("spare_occupancy", LEAF_SPARE_POINTERS * SPARE_BLOCK_NODES),
    ],
    "root_entry": [
        ("root_valid", 1),
        ("root_level", LEVEL_ID_WIDTH),
        ("root_addr", NODE_ADDR_WIDTH),
        ("default_valid", 1),
        ("default_action", ACTION_WIDTH),
    ],
    "spare_node": [
        ("bounds", 256),
        ("count", 3),
        ("counter", 7 * 10),
        ("child_block", SPARE_BLOCK_WIDTH),
        ("child_occupancy", 8),
        ("length", 8 * LEN_WIDTH),
        ("slot", 8 * 3),
    ],
    "spare_owner": [
        ("valid", 1),
        ("level", 2),
    ],
    "action": [
        ("kind", 2),
        ("reserved", 2),
        ("value", 16),
    ],
}


def struct_width(name):
    return sum(width for _, width in FIELDS[name])


FIXED_NODE_WIDTH = struct_width("fixed_node")
LEAF_EXT_WIDTH = struct_width("leaf_ext")
ROOT_ENTRY_WIDTH = struct_width("root_entry")
SPARE_NODE_WIDTH = struct_width("spare_node")
LENGTH_WORD_WIDTH = MAX_CHILDREN * LEN_WIDTH
POINTER_WORD_WIDTH = MAX_CHILDREN * SLOT_WIDTH
LEAF_WORD_WIDTH = LEAF_EXT_WIDTH + FIXED_NODE_WIDTH


def ecc_code_width(width):
    return width + ECC_CHECK * ((width + ECC_GRANULE - 1) // ECC_GRANULE)


# Generic packing


def pack(name, **values):
    word = 0
    for field, width in FIELDS[name]:
        value = values.get(field, 0)
        if value < 0 or value >> width:
            raise ValueError(f"{name}.{field} = {value} does not fit {width} bits")
        word = (word << width) | value
    return word


def unpack(name, word):
    values = {}
    for field, width in reversed(FIELDS[name]):
        values[field] = word & ((1 << width) - 1)
        word >>= width
    return values


def pack_array(elements, width):
    """Packed array: element n at bits [width*n + width-1 : width*n]."""
    word = 0
    for index, element in enumerate(elements):
        if element < 0 or element >> width:
            raise ValueError(f"array element {element} does not fit {width} bits")
        word |= element << (width * index)
    return word


def unpack_array(word, width, count):
    return [(word >> (width * index)) & ((1 << width) - 1) for index in range(count)]


# Fixed node fit


def trailing_zeros(value):
    if value == 0:
        return KEY_WIDTH
    return (value & -value).bit_length() - 1


def _window(lo, hi):
    """Smallest window_top t with every key of [lo, hi) equal above bit t."""
    return (lo ^ (hi - 1)).bit_length()


def _fit_aligned(vs, k):
    """Chooses cp, g, cs for the aligned bound values vs; None when nothing fits."""
    if k == 1:
        common = KEY_WIDTH
    else:
        common = KEY_WIDTH - (vs[0] ^ vs[-1]).bit_length()
    cp_max = min(common, SHARED_WIDTH)
    union = 0
    for v in vs:
        union |= v
    max_end = KEY_WIDTH - trailing_zeros(union)
    g_limit = min(MAX_PART_BYTES, LANES // k)

    # Plain fit: every bound ends inside the part field
    g_plain = max(1, (max_end - cp_max + 7) // 8)

    # Try a shared suffix only where it could beat the plain fit
    for g in range(1, min(g_plain, g_limit + 1)):
        cp = min(cp_max, KEY_WIDTH - 8 * g)
        tail_top = KEY_WIDTH - cp - 8 * g
        tail_mask = (1 << tail_top) - 1
        tail = None
        ok = True
        for v in vs:
            this_tail = v & tail_mask
            if this_tail:
                if tail is None:
                    tail = this_tail
                elif this_tail != tail:
                    ok = False
                    break
        if not ok or tail is None:
            continue
        cs = tail_top - trailing_zeros(tail)
        if cp + cs > SHARED_WIDTH:
            continue
        return cp, g, cs, tail >> (tail_top - cs)

    if g_plain > g_limit:
        return None
    cp = min(cp_max, KEY_WIDTH - 8 * g_plain)
    return cp, g_plain, 0, 0


def _choose(bounds, lo, hi):
    """(t, align, aligned values, (cp, g, cs, suffix)) for a non-empty node, or None."""
    k = len(bounds)
    t = _window(lo, hi)
    shift = KEY_WIDTH - t
    khigh = (lo >> t) << t
    xs = [(b - khigh) << shift for b in bounds]
    aligned = (lo - khigh) << shift >> 96

    best = None
    for align in ((aligned, 0) if aligned else (0,)):
        vs = [x - (align << 96) for x in xs] if align else xs
        chosen = _fit_aligned(vs, k)
        if chosen is None:
            continue
        if best is None or chosen[1] < best[3][1]:
            best = (t, align, vs, chosen)
        if chosen[1] == 1:
            break
    return best


def node_fits(bounds, lo, hi):
    """True when the sorted bounds of a node over [lo, hi) fit the lanes."""
    k = len(bounds)
    if k == 0:
        return True
    if k > MAX_BOUNDS:
        return False
    return _choose(bounds, lo, hi) is not None


def fit_node(bounds, lo, hi):
    """Node fields for sorted bounds strictly inside [lo, hi), or None."""
    k = len(bounds)
    if k > MAX_BOUNDS:
        return None
    fields = {
        "lane": 0,
        "shared": 0,
        "count": k,
        "part_bytes_m1": 0,
        "window_top": 0,
        "align": 0,
        "prefix_len": 0,
        "suffix_len": 0,
        "suffix_shared": 0,
        "child_base": 0,
        "action_base": 0,
    }
    if k == 0:
        return fields
    for left, right in zip(bounds, bounds[1:]):
        if left >= right:
            raise ValueError("bounds must be strictly ascending")
    if not lo < bounds[0] or not bounds[-1] < hi:
        raise ValueError("bounds must lie strictly inside the node range")

    best = _choose(bounds, lo, hi)
    if best is None:
        return None
    t, align, vs, (cp, g, cs, suffix) = best

    lanes = [0] * LANES
    suffix_shared = 0
    part_low = KEY_WIDTH - cp - 8 * g
    for index, v in enumerate(vs):
        part = (v >> part_low) & ((1 << (8 * g)) - 1)
        for byte in range(g):
            lanes[index * g + byte] = (part >> (8 * (g - 1 - byte))) & 0xFF
        if v & ((1 << part_low) - 1):
            suffix_shared |= 1 << index
    prefix = (vs[0] >> (KEY_WIDTH - cp)) if cp else 0
    fields.update(
        lane=pack_array(lanes, LANE_WIDTH),
        shared=(prefix << (SHARED_WIDTH - cp)) | suffix,
        part_bytes_m1=g - 1,
        window_top=t,
        align=align,
        prefix_len=cp,
        suffix_len=cs,
        suffix_shared=suffix_shared,
    )
    return fields


def encode_node(fields):
    return pack("fixed_node", **fields)


def decode_node(word):
    return unpack("fixed_node", word & ((1 << FIXED_NODE_WIDTH) - 1))


# Reference compare, written from the field definitions


def _field(value, top, width):
    """width bits of the 128-bit value whose msb is at bit top; bits below 0 read as 0."""
    if width == 0:
        return 0
    low = top - width + 1
    if low >= 0:
        return (value >> low) & ((1 << width) - 1)
    return (value << -low) & ((1 << width) - 1)


def node_branch(word, key):
    f = decode_node(word)
    k = f["count"]
    g = f["part_bytes_m1"] + 1
    t = f["window_top"]
    cp = f["prefix_len"]
    cs = f["suffix_len"]

    x = 0 if t == 0 else (key << (KEY_WIDTH - t)) & MASK128
    v = (x - (f["align"] << 96)) & MASK128

    cp_field = _field(v, 127, cp)
    part_field = _field(v, 127 - cp, 8 * g)
    suffix_field = _field(v, 127 - cp - 8 * g, cs)
    rest_width = max(0, KEY_WIDTH - cp - 8 * g - cs)
    rest_field = v & ((1 << rest_width) - 1)

    stored_prefix = f["shared"] >> (SHARED_WIDTH - cp) if cp else 0
    cp_gt = cp_field > stored_prefix
    cp_eq = cp_field == stored_prefix
    stored_suffix = f["shared"] & ((1 << cs) - 1)
    cs_ge = suffix_field >= stored_suffix
    cs_eq = suffix_field == stored_suffix

    lanes = unpack_array(f["lane"], LANE_WIDTH, LANES)
    branch = 0
    eq_flags = []
    for index in range(k):
        bound_part = 0
        for byte in range(g):
            bound_part = (bound_part << 8) | lanes[index * g + byte]
        part_gt = part_field > bound_part
        part_eq = part_field == bound_part
        shares = (f["suffix_shared"] >> index) & 1
        ge = cp_gt or (cp_eq and (part_gt or (part_eq and (cs_ge if shares else True))))
        eq = (
            cp_eq
            and part_eq
            and (cs_eq if shares else suffix_field == 0)
            and rest_field == 0
        )
        branch += 1 if ge else 0
        eq_flags.append(eq)
    return branch, eq_flags


def bound_values(fields, khigh):
    """Full bound values of a node, from its fields and the key bits above window_top."""
    k = fields["count"]
    g = fields["part_bytes_m1"] + 1
    t = fields["window_top"]
    cp = fields["prefix_len"]
    cs = fields["suffix_len"]
    lanes = unpack_array(fields["lane"], LANE_WIDTH, LANES)
    prefix = fields["shared"] >> (SHARED_WIDTH - cp) if cp else 0
    suffix = fields["shared"] & ((1 << cs) - 1)
    values = []
    for index in range(k):
        part = 0
        for byte in range(g):
            part = (part << 8) | lanes[index * g + byte]
        vb = prefix
        vb = (vb << (8 * g)) | part
        vb = (vb << cs) | (suffix if (fields["suffix_shared"] >> index) & 1 else 0)
        used = cp + 8 * g + cs
        vb = vb << (KEY_WIDTH - used) if used <= KEY_WIDTH else vb >> (used - KEY_WIDTH)
        total = vb + (fields["align"] << 96)
        values.append(khigh + (total >> (KEY_WIDTH - t)))
    return values


# Leaf extension and level-5 word


def encode_leaf_ext(spare_block=(0, 0, 0, 0), spare_occupancy=(0, 0, 0, 0)):
    return pack(
        "leaf_ext",
        spare_block=pack_array(spare_block, SPARE_BLOCK_WIDTH),
        spare_occupancy=pack_array(spare_occupancy, SPARE_BLOCK_NODES),
    )


def decode_leaf_ext(word):
    raw = unpack("leaf_ext", word)
    return {
        "spare_block": unpack_array(raw["spare_block"], SPARE_BLOCK_WIDTH, LEAF_SPARE_POINTERS),
        "spare_occupancy": unpack_array(
            raw["spare_occupancy"], SPARE_BLOCK_NODES, LEAF_SPARE_POINTERS
        ),
    }


def leaf_word(node_word, ext_word=0):
    return (ext_word << FIXED_NODE_WIDTH) | node_word


def split_leaf_word(word):
    return word & ((1 << FIXED_NODE_WIDTH) - 1), word >> FIXED_NODE_WIDTH


# Length and pointer words


def encode_length_word(lengths):
    if len(lengths) > MAX_CHILDREN:
        raise ValueError("too many children")
    return pack_array(lengths, LEN_WIDTH)


def decode_length_word(word):
    return unpack_array(word, LEN_WIDTH, MAX_CHILDREN)


def encode_pointer_word(slots):
    if len(slots) > MAX_CHILDREN:
        raise ValueError("too many children")
    return pack_array(slots, SLOT_WIDTH)


def decode_pointer_word(word):
    return unpack_array(word, SLOT_WIDTH, MAX_CHILDREN)


# Root entry, action, spare words


def encode_root_entry(root_valid=0, root_level=0, root_addr=0, default_valid=0, default_action=0):
    return pack(
        "root_entry",
        root_valid=root_valid,
        root_level=root_level,
        root_addr=root_addr,
        default_valid=default_valid,
        default_action=default_action,
    )


def decode_root_entry(word):
    return unpack("root_entry", word)


def encode_action(kind, value):
    return pack("action", kind=kind, reserved=0, value=value)


def decode_action(word):
    return unpack("action", word)


def encode_spare_node(
    family, bounds, counters=(), child_block=0, child_occupancy=0, lengths=(), slots=()
):
    if family == FAMILY_IPV4:
        if len(bounds) > 7:
            raise ValueError("an IPv4 spare node holds 7 bounds")
        bound_word = pack_array([b >> 96 for b in bounds], 32)
    else:
        if len(bounds) > 2:
            raise ValueError("an IPv6 spare node holds 2 bounds")
        bound_word = pack_array(list(bounds), 128)
    return pack(
        "spare_node",
        bounds=bound_word,
        count=len(bounds),
        counter=pack_array(list(counters), 10),
        child_block=child_block,
        child_occupancy=child_occupancy,
        length=pack_array(list(lengths), LEN_WIDTH),
        slot=pack_array(list(slots), 3),
    )


def decode_spare_node(word, family):
    raw = unpack("spare_node", word)
    if family == FAMILY_IPV4:
        bounds = [b << 96 for b in unpack_array(raw["bounds"], 32, raw["count"])]
    else:
        bounds = unpack_array(raw["bounds"], 128, raw["count"])
    return {
        "bounds": bounds,
        "counter": unpack_array(raw["counter"], 10, 7),
        "child_block": raw["child_block"],
        "child_occupancy": raw["child_occupancy"],
        "length": unpack_array(raw["length"], LEN_WIDTH, 8),
        "slot": unpack_array(raw["slot"], 3, 8),
    }


def encode_spare_owner(valid, level):
    return pack("spare_owner", valid=valid, level=level)


# Self-test: brute force against full-value compares


def _random_node(rng, family):
    width = FAMILY_WIDTH[family]
    scale = KEY_WIDTH - width
    style = rng.randrange(4)
    if style == 0:
        lo, hi = 0, 1 << width
    else:
        span_bits = rng.randrange(4, width + 1)
        lo = rng.randrange(0, (1 << width) - (1 << (span_bits - 1)))
        hi = min(1 << width, lo + rng.randrange(1 << (span_bits - 1), (1 << span_bits) + 1))
        if hi - lo < 2:
            hi = lo + 2
    count = rng.randrange(0, 29)
    tail = rng.randrange(1, 1 << 12)
    values = set()
    attempts = 0
    while len(values) < count and attempts < 1000:
        attempts += 1
        kind = rng.randrange(5)
        if kind == 0:
            value = rng.randrange(lo + 1, hi)
        elif kind == 1:
            # a few high bits over a common tail, for the shared suffix
            value = ((rng.randrange(lo + 1, hi) >> 12) << 12) | tail
        else:
            # aligned values, as route bounds and separators are
            zeros = rng.randrange(0, width)
            value = (rng.randrange(lo + 1, hi) >> zeros) << zeros
        if lo < value < hi:
            values.add(value)
    bounds = sorted(v << scale for v in values)
    return lo << scale, hi << scale, bounds, scale


def self_test(count=3000, seed=1):
    import random

    rng = random.Random(seed)
    fitted = 0
    checks = 0
    for trial in range(count):
        family = trial & 1
        lo, hi, bounds, scale = _random_node(rng, family)
        fields = fit_node(bounds, lo, hi)
        if fields is None:
            continue
        fitted += 1
        word = encode_node(fields)
        if decode_node(word) != fields:
            raise AssertionError("decode does not invert encode")
        t = fields["window_top"]
        if bound_values(fields, (lo >> t) << t) != bounds:
            raise AssertionError(f"bound reconstruction differs for node {trial}")
        keys = {lo, hi - (1 << scale)}
        for b in bounds:
            for delta in (-1, 0, 1):
                key = b + (delta << scale)
                if lo <= key < hi:
                    keys.add(key)
        for _ in range(20):
            keys.add(rng.randrange(lo >> scale, hi >> scale) << scale)
        for key in keys:
            branch, eq_flags = node_branch(word, key)
            expect = sum(1 for b in bounds if key >= b)
            expect_eq = [key == b for b in bounds]
            checks += 1
            if branch != expect or eq_flags != expect_eq:
                raise AssertionError(
                    f"node {trial} key {key:032x}: branch {branch} eq {eq_flags}, "
                    f"expected {expect} {expect_eq}, fields {fields}"
                )
    return fitted, checks


if __name__ == "__main__":
    fitted_nodes, key_checks = self_test()
    print(f"node_codec self-test passed: {fitted_nodes} nodes, {key_checks} keys")
