#!/usr/bin/env python3
"""Bottom-up Range Trie builder: route file in, table image out, checked by lookups."""

import argparse
import random
import sys

import node_codec as nc
from routes import FAMILY_CODE, FAMILY_OF_CODE, prefix_mask, read_routes

TOP = 1 << nc.KEY_WIDTH
FIXED_LEVELS = 6
LAST_LEVEL = FIXED_LEVELS - 1
ROOT_TABLE = 0x00
MEM_NODE = 0
MEM_LENGTH = 1
MEM_POINTER = 2
MEM_ACTION = 3
NODE_ADDR_LIMIT = 1 << nc.NODE_ADDR_WIDTH
ACTION_ADDR_LIMIT = 1 << nc.ACTION_ADDR_WIDTH


class BuildError(Exception):
    pass


def table_id(level, mem):
    return ((1 + level) << 4) | mem


def root_address(vrf, family):
    return (family << 12) | vrf


class Node:
    __slots__ = (
        "lo", "hi", "bounds", "fields", "children", "addr", "action_base",
        "lengths", "slots", "slot_actions",
    )

    def __init__(self, lo, hi, bounds, fields, children=None):
        self.lo = lo
        self.hi = hi
        self.bounds = bounds
        self.fields = fields
        self.children = children
        self.addr = None
        self.action_base = None
        self.lengths = None
        self.slots = None
        self.slot_actions = None

    def edges(self):
        return [self.lo] + self.bounds + [self.hi]


def separator(left, right):
    """Value in (left, right] with the most trailing zeros."""
    top_bit = (left ^ right).bit_length() - 1
    return (right >> top_bit) << top_bit


def _largest(count_limit, fits):
    """Largest m in [1, count_limit] with fits(m), assuming fits(1)."""
    low, high = 1, count_limit
    while low < high:
        mid = (low + high + 1) // 2
        if fits(mid):
            low = mid
        else:
            high = mid - 1
    return low


def _best_cut(most, cut_at):
    """Cut position in the upper part of [1, most] whose boundary has the most trailing zeros.

    The boundary of two nodes becomes a bound of their parent, so a round boundary
    there keeps the parent's parts narrow at the cost of slightly emptier nodes."""
    best = most
    best_zeros = -1
    for take in range(most, max(0, most - max(1, most // 4) - 1), -1):
        zeros = nc.trailing_zeros(cut_at(take))
        if zeros > best_zeros:
            best, best_zeros = take, zeros
    return best


def build_leaves(bounds, lo, hi, max_bounds=nc.MAX_BOUNDS):
    leaves = []
    start = 0
    left = lo
    total = len(bounds)
    while True:
        rest = total - start
        if rest <= max_bounds:
            fields = nc.fit_node(bounds[start:], left, hi)
            if fields is not None:
                leaves.append(Node(left, hi, bounds[start:], fields))
                return leaves

        # Test against the next bound as the high end, the widest it can become
        def fits(m):
            return nc.node_fits(bounds[start:start + m], left, bounds[start + m])

        most = _largest(min(max_bounds, rest - 1), fits)
        take = _best_cut(
            most, lambda m: separator(bounds[start + m - 1], bounds[start + m])
        )
        while True:
            cut = separator(bounds[start + take - 1], bounds[start + take])
            fields = nc.fit_node(bounds[start:start + take], left, cut)
            if fields is not None:
                break
            take -= 1
            if take == 0:
                raise BuildError("a single bound does not fit a leaf")
        leaves.append(Node(left, cut, bounds[start:start + take], fields))
        start += take

        # A separator equal to the next route bound stands for it
        if cut == bounds[start]:
            start += 1
        left = cut


def build_parents(children, max_bounds=nc.MAX_BOUNDS):
    parents = []
    start = 0
    while start < len(children):
        rest = len(children) - start

        def fits(m):
            group = children[start:start + m]
            return nc.node_fits([c.lo for c in group[1:]], group[0].lo, group[-1].hi)

        most = _largest(min(max_bounds + 1, rest), fits)
        if most < rest:
            take = _best_cut(most, lambda m: children[start + m].lo)
        else:
            take = most
        while True:
            group = children[start:start + take]
            fields = nc.fit_node([c.lo for c in group[1:]], group[0].lo, group[-1].hi)
            if fields is not None:
                break
            take -= 1
        parents.append(Node(group[0].lo, group[-1].hi, [c.lo for c in group[1:]], fields, group))
        start += take
    return parents


class Trie:
    """One bottom-aligned trie: levels[0] holds the root, levels[-1] the leaves."""

    def __init__(
        self, bounds, lo=0, hi=TOP, root_level=None, max_levels=FIXED_LEVELS, max_bounds=nc.MAX_BOUNDS
    ):
        tiers = [build_leaves(bounds, lo, hi, max_bounds)]
        while len(tiers[-1]) > 1:
            tiers.append(build_parents(tiers[-1], max_bounds))
        self.needed = len(tiers)
        if max_levels is not None and len(tiers) > max_levels:
            raise BuildError(f"trie needs {len(tiers)} levels")
        if root_level is not None:
            wanted = FIXED_LEVELS - root_level
            if len(tiers) > wanted:
                raise BuildError(f"trie needs {len(tiers)} levels, root forced to level {root_level}")
            while len(tiers) < wanted:
                only = tiers[-1][0]
                tiers.append([Node(only.lo, only.hi, [], nc.fit_node([], only.lo, only.hi), [only])])
        tiers.reverse()
        self.levels = tiers
        self.root_level = FIXED_LEVELS - len(tiers)
        self.root = tiers[0][0]

    def level_nodes(self):
        """(fixed level, nodes) from the root down."""
        return [(self.root_level + depth, nodes) for depth, nodes in enumerate(self.levels)]


# Prefix storing


class PrefixTable:
    """Routes of one VRF and family by length, for the longest route covering a range."""

    def __init__(self, routes):
        self.by_length = {}
        for route in routes:
            self.by_length.setdefault(route.length, {})[route.addr] = route.action
        self.lengths = sorted((n for n in self.by_length if n > 0), reverse=True)

    def longest_covering(self, lo, hi):
        common = nc.KEY_WIDTH - (lo ^ (hi - 1)).bit_length()
        for length in self.lengths:
            if length <= common:
                action = self.by_length[length].get(lo & prefix_mask(length))
                if action is not None:
                    return length, action
        return 0, None


def store_prefixes(trie, table, remembered=0):
    """Lengths and action slots of every node, top-down with the remembered length."""
    pending = [(trie.root, remembered)]
    while pending:
        node, carried = pending.pop()
        edges = node.edges()
        lengths = []
        actions = []
        for child in range(len(edges) - 1):
            length, action = table.longest_covering(edges[child], edges[child + 1])
            if length > carried:
                lengths.append(length)
                actions.append(action)
            else:
                lengths.append(0)
                actions.append(None)
        slot_of = {}
        slots = []
        for action in actions:
            if action is None:
                slots.append(0)
                continue
            if action not in slot_of:
                slot_of[action] = len(slot_of)
            slots.append(slot_of[action])
        node.lengths = lengths
        node.slots = slots
        node.slot_actions = sorted(slot_of.items(), key=lambda item: item[1])
        if node.children:
            for child, length in zip(node.children, lengths):
                pending.append((child, max(carried, length)))


# Address allocation


class Allocator:
    def __init__(self, node_bases=None, action_bases=None, node_depths=None, action_depths=None):
        self.node_next = list(node_bases or [0] * FIXED_LEVELS)
        self.action_next = list(action_bases or [0] * FIXED_LEVELS)
        self.node_depths = node_depths or [NODE_ADDR_LIMIT] * FIXED_LEVELS
        self.action_depths = action_depths or [ACTION_ADDR_LIMIT] * FIXED_LEVELS

    def place(self, trie, root_addr=None):
        for level, nodes in trie.level_nodes():
            for node in nodes:
                if root_addr is not None and node is trie.root:
                    node.addr = root_addr
                else:
                    node.addr = self.node_next[level]
                    self.node_next[level] += 1
                node.action_base = self.action_next[level]
                self.action_next[level] += node.fields["count"] + 1
                if node.addr >= self.node_depths[level]:
                    raise BuildError(f"level {level} node table full at {node.addr}")
                if self.action_next[level] > self.action_depths[level]:
                    raise BuildError(f"level {level} action table full")
        for _, nodes in trie.level_nodes():
            for node in nodes:
                node.fields = dict(node.fields, action_base=node.action_base)
                if node.children:
                    base = node.children[0].addr
                    for offset, child in enumerate(node.children):
                        if child.addr != base + offset:
                            raise BuildError("children are not contiguous")
                    node.fields["child_base"] = base


# Image


def trie_writes(trie):
    """Table writes of every node of a placed trie, leaves first."""
    writes = []
    for level, nodes in reversed(trie.level_nodes()):
        for node in nodes:
            for action, index in node.slot_actions:
                writes.append((table_id(level, MEM_ACTION), node.action_base + index, action))
        for node in nodes:
            word = nc.encode_node(node.fields)
            if level == LAST_LEVEL:
                word = nc.leaf_word(word, nc.encode_leaf_ext())
            writes.append((table_id(level, MEM_NODE), node.addr, word))
            writes.append((table_id(level, MEM_LENGTH), node.addr, nc.encode_length_word(node.lengths)))
            writes.append((table_id(level, MEM_POINTER), node.addr, nc.encode_pointer_word(node.slots)))
    return writes


def root_write(vrf, family, trie, default_action):
    word = nc.encode_root_entry(
        root_valid=int(trie is not None),
        root_level=trie.root_level if trie else 0,
        root_addr=trie.root.addr if trie else 0,
        default_valid=int(default_action is not None),
        default_action=default_action or 0,
    )
    return (ROOT_TABLE, root_address(vrf, family), word)


def write_image(path, writes, header):
    with open(path, "w") as out:
        for line in header:
            out.write(f"# {line}\n")
        for table, addr, data in writes:
            out.write(f"{table:02x} {addr:06x} {data:0128x}\n")


def read_image(path):
    writes = []
    with open(path) as source:
        for line in source:
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            table, addr, data = line.split()
            writes.append((int(table, 16), int(addr, 16), int(data, 16)))
    return writes


# Whole table build


def group_routes(routes):
    groups = {}
    for route in routes:
        groups.setdefault((route.vrf, route.family), []).append(route)
    return groups


def route_bounds(routes):
    bounds = set()
    for route in routes:
        if route.length == 0:
            continue
        bounds.add(route.low())
        bounds.add(route.high())
    bounds.discard(0)
    bounds.discard(TOP)
    return sorted(bounds)


def build_group(
    routes, allocator, lo=0, hi=TOP, remembered=0, root_level=None, root_addr=None,
    max_bounds=nc.MAX_BOUNDS,
):
    """Trie of one VRF and family over [lo, hi), placed and stored; None without bounds."""
    bounds = [b for b in route_bounds(routes) if lo < b < hi]
    if not bounds and root_level is None and lo == 0 and hi == TOP:
        return None
    trie = Trie(bounds, lo, hi, root_level=root_level, max_bounds=max_bounds)
    allocator.place(trie, root_addr=root_addr)
    store_prefixes(trie, PrefixTable(routes), remembered)
    return trie


def default_of(routes):
    for route in routes:
        if route.length == 0:
            return route.action
    return None


def build_image(routes, allocator, options=None):
    """Writes of the whole table: every trie, then every root entry."""
    writes = []
    roots = []
    tries = {}
    for (vrf, family), group in sorted(group_routes(routes).items()):
        trie = build_group(group, allocator, **(options or {}).get((vrf, family), {}))
        tries[(vrf, family)] = trie
        if trie is not None:
            writes += trie_writes(trie)
        roots.append(root_write(vrf, family, trie, default_of(group)))
    return writes + roots, tries


# Self-check: walk the image with the reference compare against a brute-force LPM


class ImageWalker:
    def __init__(self, writes):
        self.memory = {}
        for table, addr, data in writes:
            self.memory[(table, addr)] = data

    def apply(self, writes):
        for table, addr, data in writes:
            self.memory[(table, addr)] = data

    def read(self, table, addr):
        if (table, addr) not in self.memory:
            raise BuildError(f"read of unwritten word {table:02x}:{addr:06x}")
        return self.memory[(table, addr)]

    def lookup(self, vrf, family, key):
        """(matched, length, action) exactly as the pipeline resolves it."""
        entry = nc.decode_root_entry(self.memory.get((ROOT_TABLE, root_address(vrf, family)), 0))
        matched = bool(entry["default_valid"])
        length = 0
        action = entry["default_action"]
        if not entry["root_valid"]:
            return matched, length, action
        level = entry["root_level"]
        addr = entry["root_addr"]
        while level <= LAST_LEVEL:
            word = self.read(table_id(level, MEM_NODE), addr)
            node_word, ext_word = nc.split_leaf_word(word) if level == LAST_LEVEL else (word, 0)
            branch, _ = nc.node_branch(node_word, key)
            fields = nc.decode_node(node_word)
            child_length = nc.decode_length_word(self.read(table_id(level, MEM_LENGTH), addr))[branch]
            slot = nc.decode_pointer_word(self.read(table_id(level, MEM_POINTER), addr))[branch]
            if child_length and child_length <= length:
                # the storing rule keeps a length only below shorter remembered ones
                raise BuildError(f"level {level} node {addr:#x} stores /{child_length} under /{length}")
            if child_length > length:
                length = child_length
                matched = True
                action = self.read(table_id(level, MEM_ACTION), fields["action_base"] + slot)
            if level == LAST_LEVEL:
                ext = nc.decode_leaf_ext(ext_word)
                if (ext["spare_occupancy"][branch // 8] >> (branch % 8)) & 1:
                    raise BuildError("spare subtrees are not built here")
                break
            addr = fields["child_base"] + branch
            level += 1
        return matched, length, action


def brute_force_lpm(routes, key):
    best = None
    for route in routes:
        if route.low() <= key < route.high():
            if best is None or route.length > best.length:
                best = route
    if best is None:
        return False, 0, None
    return True, best.length, best.action


class LengthIndex:
    """Exact LPM by probing every present length, for tables too large to scan."""

    def __init__(self, routes):
        self.by_length = {}
        for route in routes:
            self.by_length.setdefault(route.length, {})[route.addr] = route.action
        self.lengths = sorted(self.by_length, reverse=True)

    def lookup(self, key):
        for length in self.lengths:
            action = self.by_length[length].get(key & prefix_mask(length))
            if action is not None:
                return True, length, action
        return False, 0, None


def check_keys(routes, family, rng, random_keys):
    unit = 1 << (nc.KEY_WIDTH - nc.FAMILY_WIDTH[family])
    keys = {0, TOP - unit}
    for bound in route_bounds(routes):
        for delta in (-unit, 0, unit):
            if 0 <= bound + delta < TOP:
                keys.add(bound + delta)
    for _ in range(random_keys):
        keys.add(rng.getrandbits(nc.FAMILY_WIDTH[family]) * unit)
    return sorted(keys)


def check_image(walker, routes, vrf_families=None, random_keys=64, seed=1, scan_limit=400):
    """Looks up keys near every bound and random keys; returns the number of keys checked."""
    rng = random.Random(seed)
    groups = group_routes(routes)
    for pair in vrf_families or []:
        groups.setdefault(pair, [])
    checked = 0
    for (vrf, family), group in sorted(groups.items()):
        index = LengthIndex(group) if len(group) > scan_limit else None
        for key in check_keys(group, family, rng, random_keys):
            expect = index.lookup(key) if index else brute_force_lpm(group, key)
            matched, length, action = walker.lookup(vrf, family, key)
            got = (matched, length, action if matched else None)
            if not expect[0]:
                expect = (False, 0, None)
            if got != expect:
                raise BuildError(
                    f"vrf {vrf} family {FAMILY_CODE[family]} key {key:032x}: image gives {got}, "
                    f"routes give {expect}"
                )
            checked += 1
    return checked


def parse_bases(text):
    values = [int(v, 0) for v in text.split(",")]
    if len(values) != FIXED_LEVELS:
        raise argparse.ArgumentTypeError("give one base per fixed level")
    return values


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--routes", required=True)
    parser.add_argument("--out", help="image file")
    parser.add_argument(
        "--verify", nargs="+", metavar="IMAGE",
        help="apply these image files in order and check them against the routes instead of building",
    )
    parser.add_argument("--node-bases", type=parse_bases, help="first node address per level")
    parser.add_argument("--action-bases", type=parse_bases, help="first action address per level")
    parser.add_argument("--vrf", type=int, help="build only this VRF")
    parser.add_argument("--family", type=int, choices=(4, 6), help="build only this family")
    parser.add_argument("--root-level", type=int, help="force the root level (with --vrf, --family)")
    parser.add_argument("--root-addr", type=lambda v: int(v, 0), help="force the root address")
    parser.add_argument("--commit-out", help="write root entries here instead of the image")
    parser.add_argument("--random-keys", type=int, default=64, help="random check keys per VRF and family")
    args = parser.parse_args(argv)

    routes = read_routes(args.routes)
    if args.verify:
        walker = ImageWalker([])
        for path in args.verify:
            walker.apply(read_image(path))
        checked = check_image(walker, routes, random_keys=args.random_keys)
        print(f"build.py: {checked} keys checked against {' + '.join(args.verify)}")
        return
    if args.out is None:
        parser.error("--out is required when building")
    if args.vrf is not None:
        routes = [r for r in routes if r.vrf == args.vrf]
    if args.family is not None:
        routes = [r for r in routes if r.family == FAMILY_OF_CODE[args.family]]
    allocator = Allocator(args.node_bases, args.action_bases)

    if args.root_level is not None or args.root_addr is not None:
        groups = group_routes(routes)
        if len(groups) != 1:
            raise SystemExit("forcing the root needs exactly one VRF and family")
        (vrf, family), group = next(iter(groups.items()))
        trie = build_group(group, allocator, root_level=args.root_level, root_addr=args.root_addr)
        body = trie_writes(trie)
        roots = [root_write(vrf, family, trie, default_of(group))]
    else:
        writes, _ = build_image(routes, allocator)
        body = [w for w in writes if w[0] != ROOT_TABLE]
        roots = [w for w in writes if w[0] == ROOT_TABLE]

    walker = ImageWalker(body + roots)
    checked = check_image(walker, routes, random_keys=args.random_keys)

    command = "python3 dv/builder/build.py " + " ".join(argv if argv is not None else sys.argv[1:])
    header = [f"generated by build.py: {command}", "table_id addr data"]
    if args.commit_out:
        write_image(args.out, body, header)
        write_image(args.commit_out, roots, header)
    else:
        write_image(args.out, body + roots, header)
    print(f"build.py: {len(body) + len(roots)} writes, {checked} keys checked")


if __name__ == "__main__":
    main()
