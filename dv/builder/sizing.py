#!/usr/bin/env python3
"""Per-level table sizes from the builder on the full synthetic tables."""

import argparse
import multiprocessing
import random
import time

import node_codec as nc
from build import FIXED_LEVELS, Trie, group_routes, route_bounds
from routes import generate

IPV4_ROUTES = 1 << 20
IPV6_ROUTES = 1 << 18
ALL_VRFS = 4096
SHADOW_MARGIN = 0.25
DEPTH_STEP = 2048
SEED = 1

RUNS = [
    (family, count, style, vrfs)
    for family, count in ((0, IPV4_ROUTES), (1, IPV6_ROUTES))
    for style in ("skewed", "uniform")
    for vrfs in (1, ALL_VRFS)
]


def walk_check(trie, rng, keys):
    """Descends the encoded nodes and checks that every key ends in the leaf child holding it."""
    leaves = trie.levels[-1]
    samples = []
    for _ in range(keys):
        leaf = leaves[rng.randrange(len(leaves))]
        edges = leaf.edges()
        child = rng.randrange(len(edges) - 1)
        low, high = edges[child], edges[child + 1]
        if low == high:
            continue
        samples += [low, high - 1, rng.randrange(low, high)]
    for key in samples:
        node = trie.root
        while True:
            branch, _ = nc.node_branch(nc.encode_node(node.fields), key)
            if node.children is None:
                edges = node.edges()
                if not edges[branch] <= key < edges[branch + 1]:
                    raise AssertionError(f"key {key:032x} lands outside its leaf child")
                break
            node = node.children[branch]
    return len(samples)


def size_run(run):
    family, count, style, vrfs = run
    started = time.time()
    routes = generate(family, count, vrfs, style, SEED)
    rng = random.Random(SEED)
    nodes = [0] * FIXED_LEVELS
    children = [0] * FIXED_LEVELS
    bound_total = 0
    deepest = 0
    too_deep = 0
    keys_checked = 0
    groups = group_routes(routes)
    sampled = set(rng.sample(sorted(groups), min(len(groups), 32)))
    for pair, group in sorted(groups.items()):
        bounds = route_bounds(group)
        if not bounds:
            continue
        trie = Trie(bounds, max_levels=None)
        bound_total += len(bounds)
        deepest = max(deepest, trie.needed)
        if trie.needed > FIXED_LEVELS:
            too_deep += 1
        for depth, tier in enumerate(trie.levels):
            level = FIXED_LEVELS - trie.needed + depth
            # levels above 0 do not exist; count them at level 0 to show the overflow
            slot = max(level, 0)
            nodes[slot] += len(tier)
            children[slot] += sum(node.fields["count"] + 1 for node in tier)
        if pair in sampled:
            keys_checked += walk_check(trie, rng, 2000 // len(sampled) + 1)
    return {
        "run": run,
        "routes": len(routes),
        "tries": len(groups),
        "bounds": bound_total,
        "nodes": nodes,
        "children": children,
        "deepest": deepest,
        "too_deep": too_deep,
        "keys": keys_checked,
        "seconds": time.time() - started,
    }


def round_up(value, step):
    return max(step, (value + step - 1) // step * step)


def run_name(run):
    family, count, style, vrfs = run
    return f"IPv{4 if family == 0 else 6} {count // 1024}K {style}, {vrfs} VRF{'s' if vrfs > 1 else ''}"


def report(results, elapsed):
    lines = []
    out = lines.append
    out("Annecy-LPM fixed-level sizing")
    out("")
    out(f"Tables: {IPV4_ROUTES} IPv4 and {IPV6_ROUTES} IPv6 routes from routes.py, seed {SEED},")
    out("skewed (BGP-like lengths and clustering) and uniform (length uniform over the")
    out("address width, address uniform), each in one VRF and spread over 4096 VRFs.")
    out("Depth = nodes (or action slots) a level needs; every node reserves one action")
    out("slot per child.")
    out("")
    for result in results:
        out(
            f"{run_name(result['run'])}: {result['tries']} trie{'s' if result['tries'] > 1 else ''}, "
            f"{result['bounds']} bounds, "
            f"deepest trie {result['deepest']} levels"
            + (f", {result['too_deep']} tries need more than {FIXED_LEVELS}" if result["too_deep"] else "")
            + f", {result['keys']} walk checks"
        )
        out("  level      nodes   children")
        for level in range(FIXED_LEVELS):
            out(f"  {level:5d} {result['nodes'][level]:10d} {result['children'][level]:10d}")
    out("")

    node_widths = [nc.FIXED_NODE_WIDTH] * (FIXED_LEVELS - 1) + [nc.LEAF_WORD_WIDTH]
    out(
        f"Shipped depth per level = (largest IPv4 figure + largest IPv6 figure) x "
        f"{1 + SHADOW_MARGIN:.2f}"
    )
    out(f"(shadow margin for subtree replacement), rounded up to a multiple of {DEPTH_STEP}.")
    out("SRAM bits include SECDED (8 check bits per 64-bit granule).")
    out("")
    out("  level   node need  node depth  action need  action depth   node+len+ptr bits   action bits")
    total_bits = 0
    shipped_nodes = []
    shipped_actions = []
    for level in range(FIXED_LEVELS):
        need_nodes = sum(
            max(r["nodes"][level] for r in results if r["run"][0] == family) for family in (0, 1)
        )
        need_actions = sum(
            max(r["children"][level] for r in results if r["run"][0] == family) for family in (0, 1)
        )
        depth_nodes = round_up(int(need_nodes * (1 + SHADOW_MARGIN) + 0.999), DEPTH_STEP)
        depth_actions = round_up(int(need_actions * (1 + SHADOW_MARGIN) + 0.999), DEPTH_STEP)
        shipped_nodes.append(depth_nodes)
        shipped_actions.append(depth_actions)
        row_bits = (
            nc.ecc_code_width(node_widths[level])
            + nc.ecc_code_width(nc.LENGTH_WORD_WIDTH)
            + nc.ecc_code_width(nc.POINTER_WORD_WIDTH)
        )
        node_bits = depth_nodes * row_bits
        action_bits = depth_actions * nc.ecc_code_width(nc.ACTION_WIDTH)
        total_bits += node_bits + action_bits
        out(
            f"  {level:5d} {need_nodes:11d} {depth_nodes:11d} {need_actions:12d} {depth_actions:13d}"
            f" {node_bits:19d} {action_bits:13d}"
        )
    root_bits = 8192 * nc.ecc_code_width(nc.ROOT_ENTRY_WIDTH)
    total_bits += root_bits
    out("")
    out("Word widths with SECDED:")
    out(f"  node levels 0..4   {nc.FIXED_NODE_WIDTH} -> {nc.ecc_code_width(nc.FIXED_NODE_WIDTH)}")
    out(f"  node level 5       {nc.LEAF_WORD_WIDTH} -> {nc.ecc_code_width(nc.LEAF_WORD_WIDTH)}")
    out(f"  length             {nc.LENGTH_WORD_WIDTH} -> {nc.ecc_code_width(nc.LENGTH_WORD_WIDTH)}")
    out(f"  pointer            {nc.POINTER_WORD_WIDTH} -> {nc.ecc_code_width(nc.POINTER_WORD_WIDTH)}")
    out(f"  action             {nc.ACTION_WIDTH} -> {nc.ecc_code_width(nc.ACTION_WIDTH)}")
    out(f"  root entry         {nc.ROOT_ENTRY_WIDTH} -> {nc.ecc_code_width(nc.ROOT_ENTRY_WIDTH)}")
    out("")
    out(f"Root table: 8192 x {nc.ecc_code_width(nc.ROOT_ENTRY_WIDTH)} = {root_bits} bits")
    out(f"Fixed levels and root table: {total_bits} bits ({total_bits / 1e6:.1f} Mbit)")
    out("")
    out("FixedNodeDepth   = '{" + ", ".join(str(d) for d in shipped_nodes) + "}")
    out("FixedActionDepth = '{" + ", ".join(str(d) for d in shipped_actions) + "}")
    fits = all(r["deepest"] <= FIXED_LEVELS for r in results)
    out("")
    out(
        f"All tables fit {FIXED_LEVELS} fixed levels."
        if fits
        else f"Some tables do NOT fit {FIXED_LEVELS} fixed levels (see the deepest trie above)."
    )
    out(f"Run time {elapsed:.0f} s.")
    return "\n".join(lines) + "\n"


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()

    started = time.time()
    with multiprocessing.Pool(args.jobs) as pool:
        results = pool.map(size_run, RUNS, chunksize=1)
    text = report(results, time.time() - started)
    with open(args.out, "w") as out:
        out.write(text)
    print(text, end="")


if __name__ == "__main__":
    main()
