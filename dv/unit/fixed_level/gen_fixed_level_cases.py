#!/usr/bin/env python3
"""Slot stream generator for the fixed-level testbench.

Writes, per level under test, a stream of one slot per cycle with the table writes posted on the
command bus, backdoor ECC faults, and the expected next_slot, next_action and walk info of every
slot. Expectations come from a table model of the level that applies table writes in slot order
and picks branches from the full bound values.

    gen_fixed_level_cases.py [--seed N] [--cycles N] [--out DIR]
"""

import argparse
import bisect
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "builder"))
sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "fixed_pe"))

import node_codec as codec  # noqa: E402
from gen_fixed_pe_cases import draw_node, pack_record  # noqa: E402

# Levels under test: an inner level and the leaf level, with small tables
CONFIGS = [
    {"name": "level1", "level": 1, "latency": 5, "node_depth": 32, "action_depth": 128},
    {"name": "level5", "level": 5, "latency": 6, "node_depth": 32, "action_depth": 128},
]

SLOT_IDLE, SLOT_LOOKUP, SLOT_TOKEN_LOW, SLOT_TOKEN_HIGH = 0, 1, 2, 3
SLOT_WRITE_A, SLOT_WRITE_B, SLOT_TABLE_WRITE, SLOT_SCRUB = 4, 5, 6, 7
READ_KINDS = (SLOT_LOOKUP, SLOT_TOKEN_LOW, SLOT_TOKEN_HIGH)
LEVEL_NONE = 15
LEVEL_SPARE_FIRST = 6
FIXED_LEVELS = 6
MEM_NODE, MEM_LENGTH, MEM_POINTER, MEM_ACTION = 0, 1, 2, 3
BUFFER_DEPTH = 4
SEQ_WIDTH = 4

SLOT = [
    ("kind", 3),
    ("seq", 4),
    ("vrf", 12),
    ("family", 1),
    ("key", 128),
    ("hash", 16),
    ("tag", 16),
    ("next_level", 4),
    ("next_addr", 20),
    ("match_len", 8),
    ("match_action", 20),
    ("matched", 1),
    ("default_hit", 1),
    ("error", 1),
    ("top", 1),
]

ACTION = [("valid", 1), ("action", 20), ("error", 1)]

WALK = [
    ("valid", 1),
    ("high", 1),
    ("error", 1),
    ("branch", 5),
    ("eq", 28),
    ("node_addr", 20),
]

# One line per cycle; expectations belong to the slot of the same line
CYCLE_RECORD = [
    ("post_valid", 1),
    ("post_index", 15),
    ("slot", sum(w for _, w in SLOT)),
    ("prev_action", sum(w for _, w in ACTION)),
    ("inject_valid", 1),
    ("inject_mem", 2),
    ("inject_addr", 16),
    ("inject_bit0", 10),
    ("inject_bit1", 10),
    ("inject_double", 1),
    ("exp_slot", sum(w for _, w in SLOT)),
    ("exp_action", sum(w for _, w in ACTION)),
    ("exp_walk", sum(w for _, w in WALK)),
    ("exp_corrected", 2),
    ("exp_uncorrectable", 2),
]

POST_RECORD = [
    ("seq", 4),
    ("table_id", 8),
    ("addr", 24),
    ("data", 512),
]


def pack_struct(layout, values):
    return pack_record(layout, values)


def hex_line(layout, values):
    width = sum(w for _, w in layout)
    return f"{pack_record(layout, values):0{(width + 3) // 4}x}"


class Node:
    """A node as the model keeps it: fields, full bounds and key range."""

    def __init__(self, fields, bounds, lo, hi, scale, ext):
        self.fields = fields
        self.bounds = bounds
        self.lo = lo
        self.hi = hi
        self.scale = scale
        self.blocks, self.occupancy = ext

    def word(self, leaf):
        node_word = codec.encode_node(self.fields)
        if leaf:
            return codec.leaf_word(node_word, codec.encode_leaf_ext(self.blocks, self.occupancy))
        return node_word


def zero_node():
    fields = codec.decode_node(0)
    return Node(fields, [], 0, 1 << 128, 0, ([0] * 4, [0] * 4))


class LevelModel:
    def __init__(self, config, rng):
        self.cfg = config
        self.rng = rng
        self.level = config["level"]
        self.leaf = self.level == FIXED_LEVELS - 1
        depth = config["node_depth"]
        self.node = [zero_node() for _ in range(depth)]
        self.length = [[0] * codec.MAX_CHILDREN for _ in range(depth)]
        self.pointer = [[0] * codec.MAX_CHILDREN for _ in range(depth)]
        self.action = [0] * config["action_depth"]
        self.buffers = {mem: [] for mem in (MEM_NODE, MEM_LENGTH, MEM_POINTER, MEM_ACTION)}
        self.corrupt = {}
        self.posts = []
        self.cycles = []
        self.bus_queue = []
        self.seq = 0
        self.seq_posts = {}
        self.tag = 0
        self.counts = {"win": 0, "pass": 0, "tw": 0, "old": 0, "new": 0, "token": 0}

    # Table writes -------------------------------------------------------------------------------

    def table_id(self, mem):
        return ((1 + self.level) << 4) | mem

    def post(self, mem, addr, value, seq):
        """Queues a table write on the bus; returns nothing, the model applies it at its slot."""
        self.bus_queue.append((mem, addr, value, seq))
        self.seq_posts.setdefault(seq, []).append((mem, addr, value))

    def apply_table_write_slot(self, seq):
        for mem, buffer in self.buffers.items():
            if buffer and buffer[0][0] == seq:
                _, addr, value = buffer.pop(0)
                if mem == MEM_NODE:
                    self.node[addr] = value
                elif mem == MEM_LENGTH:
                    self.length[addr] = value
                elif mem == MEM_POINTER:
                    self.pointer[addr] = value
                else:
                    self.action[addr] = value
                self.corrupt.pop((mem, addr), None)

    def encode_post(self, mem, addr, value):
        if mem == MEM_NODE:
            return value.word(self.leaf)
        if mem == MEM_LENGTH:
            return codec.encode_length_word(value)
        if mem == MEM_POINTER:
            return codec.encode_pointer_word(value)
        return value

    # Content ------------------------------------------------------------------------------------

    def new_node(self):
        scale, lo, hi, bounds, fields = draw_node(self.rng)
        fields = dict(fields)
        fields["child_base"] = self.rng.randrange(1 << codec.NODE_ADDR_WIDTH)
        fields["action_base"] = self.rng.randrange(self.cfg["action_depth"] - codec.MAX_CHILDREN)
        blocks = [self.rng.randrange(1 << codec.SPARE_BLOCK_WIDTH) for _ in range(4)]
        occupancy = [self.rng.randrange(256) for _ in range(4)]
        return Node(fields, bounds, lo, hi, scale, (blocks, occupancy))

    def new_children(self, node):
        children = len(node.bounds) + 1
        lengths = [0] * codec.MAX_CHILDREN
        slots = [0] * codec.MAX_CHILDREN
        for child in range(children):
            lengths[child] = self.rng.choice([0, self.rng.randrange(1, 33), self.rng.randrange(1, 129)])
            slots[child] = self.rng.randrange(children)
        return lengths, slots

    def draw_key(self, node):
        if not node.bounds or self.rng.randrange(3) == 0:
            return self.rng.randrange(node.lo >> node.scale, node.hi >> node.scale) << node.scale
        bound = self.rng.choice(node.bounds)
        key = bound + self.rng.choice([-1, 0, 1]) * (1 << node.scale)
        return min(max(key, node.lo), node.hi - (1 << node.scale))

    # Slots --------------------------------------------------------------------------------------

    def base_slot(self, kind):
        self.tag += 1
        return {
            "kind": kind,
            "seq": self.rng.randrange(16),
            "vrf": self.rng.randrange(1 << 12),
            "family": self.rng.randrange(2),
            "key": self.rng.randrange(1 << 128),
            "hash": self.rng.randrange(1 << 16),
            "tag": self.tag & 0xFFFF,
            "next_level": self.level,
            "next_addr": 0,
            "match_len": self.rng.choice([0, 0, self.rng.randrange(64), self.rng.randrange(256)]),
            "match_action": self.rng.randrange(1 << 20),
            "matched": self.rng.randrange(2),
            "default_hit": self.rng.randrange(2),
            "error": int(self.rng.randrange(20) == 0),
            "top": 0,
        }

    def read_slot(self, addr, kind=None, key=None, match_len=None):
        slot = self.base_slot(kind if kind is not None else self.rng.choice(READ_KINDS))
        slot["next_addr"] = addr
        slot["key"] = key if key is not None else self.draw_key(self.node[addr])
        if match_len is not None:
            slot["match_len"] = match_len
        return slot

    def pass_slot(self):
        choice = self.rng.randrange(4)
        if choice == 0:
            slot = self.base_slot(self.rng.choice(READ_KINDS))
            slot["next_level"] = self.rng.choice(
                [lvl for lvl in (0, 1, 2, 3, 4, 5, 6, 7, 8, LEVEL_NONE) if lvl != self.level]
            )
        else:
            slot = self.base_slot(self.rng.choice([SLOT_IDLE, SLOT_WRITE_A, SLOT_WRITE_B, SLOT_SCRUB]))
        slot["next_addr"] = self.rng.randrange(self.cfg["node_depth"])
        return slot

    def idle_slot(self):
        slot = self.base_slot(SLOT_IDLE)
        slot["match_len"] = 0
        slot["error"] = 0
        return slot

    def evaluate(self, slot, prev_action):
        """Expected next_slot, next_action, walk info and ECC event counts of one slot."""
        out = dict(slot)
        action = {"valid": 0, "action": 0, "error": 0}
        walk = {"valid": 0, "high": 0, "error": 0, "branch": 0, "eq": 0, "node_addr": 0}
        corrected = uncorrectable = 0
        if prev_action["valid"]:
            out["match_action"] = prev_action["action"]
        if prev_action["error"]:
            out["error"] = 1

        reads = slot["kind"] in READ_KINDS and slot["next_level"] == self.level
        if slot["kind"] == SLOT_TABLE_WRITE:
            self.apply_table_write_slot(slot["seq"])
            self.counts["tw"] += 1
        if not reads:
            self.counts["pass"] += 1
            return out, action, walk, corrected, uncorrectable

        addr = slot["next_addr"]
        node = self.node[addr]
        key = slot["key"]
        branch = bisect.bisect_right(node.bounds, key)
        eq = sum(1 << i for i, bound in enumerate(node.bounds) if bound == key)
        faults = [self.corrupt.get((mem, addr)) for mem in (MEM_NODE, MEM_LENGTH, MEM_POINTER)]
        corrected += sum(1 for fault in faults if fault == "single")
        uncorrectable += sum(1 for fault in faults if fault == "double")
        error = "double" in faults

        if slot["kind"] != SLOT_LOOKUP:
            self.counts["token"] += 1
            walk = {
                "valid": 1,
                "high": int(slot["kind"] == SLOT_TOKEN_HIGH),
                "error": int(error),
                "branch": branch,
                "eq": eq,
                "node_addr": addr,
            }

        if error:
            out["error"] = 1
            out["next_level"] = LEVEL_NONE
            return out, action, walk, corrected, uncorrectable

        length = self.length[addr][branch]
        if length > slot["match_len"]:
            self.counts["win"] += 1
            out["match_len"] = length
            out["matched"] = 1
            out["default_hit"] = 0
            action_addr = node.fields["action_base"] + self.pointer[addr][branch]
            fault = self.corrupt.get((MEM_ACTION, action_addr))
            action = {"valid": 1, "action": self.action[action_addr], "error": 0}
            if fault == "single":
                corrected += 1
            elif fault == "double":
                uncorrectable += 1
                action["error"] = 1
        if not self.leaf:
            out["next_level"] = self.level + 1
            out["next_addr"] = (node.fields["child_base"] + branch) % (1 << codec.NODE_ADDR_WIDTH)
        elif (node.occupancy[branch // 8] >> (branch % 8)) & 1:
            out["next_level"] = LEVEL_SPARE_FIRST
            out["next_addr"] = node.blocks[branch // 8] * 8 + branch % 8
        else:
            out["next_level"] = LEVEL_NONE
        return out, action, walk, corrected, uncorrectable

    # Stream -------------------------------------------------------------------------------------

    def emit(self, slot, inject=None):
        """One cycle: the next queued bus write, the slot and its expectations."""
        post_valid = 0
        post_index = 0
        if self.bus_queue:
            mem, addr, value, seq = self.bus_queue.pop(0)
            post_valid = 1
            post_index = len(self.posts)
            if mem is None:
                # a write for another unit's table, which this level must not capture
                self.posts.append({"seq": seq, "table_id": value, "addr": addr, "data": addr * 3})
            else:
                self.buffers[mem].append((seq, addr, value))
                if len(self.buffers[mem]) > BUFFER_DEPTH:
                    raise SystemExit("generator overfilled a table-write buffer")
                self.posts.append(
                    {
                        "seq": seq,
                        "table_id": self.table_id(mem),
                        "addr": addr,
                        "data": self.encode_post(mem, addr, value),
                    }
                )
        if inject is not None:
            mem, addr, bits, double = inject
            self.corrupt[(mem, addr)] = "double" if double else "single"
        prev_action = {"valid": 0, "action": 0, "error": 0}
        if slot["kind"] != SLOT_IDLE or self.rng.randrange(4) == 0:
            if self.rng.randrange(4) == 0:
                prev_action = {
                    "valid": 1,
                    "action": self.rng.randrange(1 << 20),
                    "error": int(self.rng.randrange(10) == 0),
                }
        out, action, walk, corrected, uncorrectable = self.evaluate(slot, prev_action)
        self.cycles.append(
            {
                "post_valid": post_valid,
                "post_index": post_index,
                "slot": pack_struct(SLOT, slot),
                "prev_action": pack_struct(ACTION, prev_action),
                "inject_valid": int(inject is not None),
                "inject_mem": inject[0] if inject else 0,
                "inject_addr": inject[1] if inject else 0,
                "inject_bit0": inject[2][0] if inject else 0,
                "inject_bit1": inject[2][1] if inject else 0,
                "inject_double": int(inject[3]) if inject else 0,
                "exp_slot": pack_struct(SLOT, out),
                "exp_action": pack_struct(ACTION, action),
                "exp_walk": pack_struct(WALK, walk),
                "exp_corrected": corrected,
                "exp_uncorrectable": uncorrectable,
            }
        )

    def next_seq(self):
        seq = self.seq
        self.seq = (self.seq + 1) % (1 << SEQ_WIDTH)
        return seq

    def commit(self, addr, node=None, children=None, action_entries=()):
        """Posts a node with its child words (and action entries) under one seq, returns the seq."""
        seq = self.next_seq()
        if node is not None:
            self.post(MEM_NODE, addr, node, seq)
        if children is not None:
            self.post(MEM_LENGTH, addr, children[0], seq)
            self.post(MEM_POINTER, addr, children[1], seq)
        for action_addr, value in action_entries:
            self.post(MEM_ACTION, action_addr, value, seq)
        return seq

    def drain_bus(self, filler):
        while self.bus_queue:
            self.emit(filler())

    def table_write_slot(self, seq):
        slot = self.base_slot(SLOT_TABLE_WRITE)
        slot["seq"] = seq
        slot["next_level"] = self.rng.choice([self.level, LEVEL_NONE])
        return slot

    def random_action_entries(self, node, count):
        entries = []
        for _ in range(count):
            entries.append(
                (
                    node.fields["action_base"] + self.rng.randrange(codec.MAX_CHILDREN),
                    self.rng.randrange(1 << 20),
                )
            )
        return entries

    def code_width(self, mem):
        if mem == MEM_NODE:
            width = codec.LEAF_WORD_WIDTH if self.leaf else codec.FIXED_NODE_WIDTH
        elif mem == MEM_LENGTH:
            width = codec.LENGTH_WORD_WIDTH
        elif mem == MEM_POINTER:
            width = codec.POINTER_WORD_WIDTH
        else:
            width = codec.ACTION_WIDTH
        return width

    def fault_bits(self, mem, double):
        """One bit of the code word, or two bits of the same granule."""
        width = self.code_width(mem)
        granules = (width + 63) // 64
        granule = self.rng.randrange(granules)
        data_bits = list(range(64 * granule, min(64 * granule + 64, width)))
        check_bits = list(range(width + 8 * granule, width + 8 * granule + 8))
        bits = self.rng.sample(data_bits + check_bits, 2)
        if not double:
            bits[1] = bits[0]
        return bits

    def build(self, cycles):
        rng = self.rng
        depth = self.cfg["node_depth"]
        written = []

        # Fill part of the level through table writes
        for addr in rng.sample(range(depth), depth * 3 // 4):
            node = self.new_node()
            children = self.new_children(node)
            seq = self.commit(addr, node, children, self.random_action_entries(node, 1))
            self.drain_bus(self.idle_slot)
            self.emit(self.table_write_slot(seq))
            written.append(addr)

        # Lookups over the whole level, including never-written nodes
        for _ in range(200):
            self.emit(self.read_slot(rng.randrange(depth)))

        # Replacements with lookups just ahead of and just behind the table-write slot
        for _ in range(30):
            addr = rng.choice(written)
            old_node = self.node[addr]
            node = self.new_node()
            children = self.new_children(node)
            seq = self.commit(addr, node, children, self.random_action_entries(node, 1))
            self.drain_bus(lambda: self.read_slot(rng.randrange(depth)))
            for _ in range(rng.randrange(1, 3)):
                self.emit(self.read_slot(addr, key=self.draw_key(old_node)))
                self.counts["old"] += 1
            self.emit(self.table_write_slot(seq))
            for _ in range(rng.randrange(1, 3)):
                self.emit(self.read_slot(addr, key=self.draw_key(node)))
                self.counts["new"] += 1

        # Length-only and action-only writes between lookups of the same node
        for _ in range(20):
            addr = rng.choice(written)
            node = self.node[addr]
            lengths = [rng.randrange(1, 129) for _ in range(codec.MAX_CHILDREN)]
            seq = self.commit(addr, children=(lengths, self.pointer[addr]))
            self.drain_bus(lambda: self.read_slot(addr))
            self.emit(self.read_slot(addr, match_len=0))
            self.emit(self.table_write_slot(seq))
            self.emit(self.read_slot(addr, match_len=0))
            # A table takes one write per table-write slot
            for slot in sorted(set(self.pointer[addr]))[:3]:
                entry = (node.fields["action_base"] + slot, rng.randrange(1 << 20))
                seq = self.commit(addr, action_entries=[entry])
                self.drain_bus(lambda: self.read_slot(addr, match_len=0))
                self.emit(self.read_slot(addr, match_len=0))
                self.emit(self.table_write_slot(seq))
                self.emit(self.read_slot(addr, match_len=0))

        # ECC faults: corrupt a word behind an idle pipeline, read it once, then rewrite it
        for round_index in range(4):
            for mem in (MEM_NODE, MEM_LENGTH, MEM_POINTER, MEM_ACTION):
                for double in (False, True):
                    addr = rng.choice(written)
                    node = self.node[addr]
                    key = self.draw_key(node)
                    branch = bisect.bisect_right(node.bounds, key)
                    target = addr
                    if mem == MEM_ACTION:
                        if self.length[addr][branch] == 0:
                            continue
                        target = node.fields["action_base"] + self.pointer[addr][branch]
                    for _ in range(10):
                        self.emit(self.idle_slot())
                    bits = self.fault_bits(mem, double)
                    self.emit(self.idle_slot(), inject=(mem, target, bits, double))
                    self.emit(self.read_slot(addr, key=key, match_len=0))
                    for _ in range(10):
                        self.emit(self.idle_slot())
                    if mem == MEM_NODE:
                        seq = self.commit(addr, node=node)
                    elif mem in (MEM_LENGTH, MEM_POINTER):
                        seq = self.commit(addr, children=(self.length[addr], self.pointer[addr]))
                    else:
                        seq = self.commit(addr, action_entries=[(target, self.action[target])])
                    self.drain_bus(self.idle_slot)
                    self.emit(self.table_write_slot(seq))

        # Mixed traffic to the end: reads, pass-through slots, and commits now and then
        while len(self.cycles) < cycles:
            if not self.bus_queue and rng.randrange(40) == 0:
                # two commits posted before the first one's slot, so a later seq waits at the head
                first_addr, second_addr = rng.sample(written, 2)
                first = self.new_node()
                second = self.new_node()
                first_seq = self.commit(first_addr, first, self.new_children(first))
                second_seq = self.commit(second_addr, second, self.new_children(second),
                                         self.random_action_entries(second, 1))
                self.drain_bus(lambda: self.read_slot(rng.choice(written)))
                self.emit(self.read_slot(first_addr))
                self.emit(self.table_write_slot(first_seq))
                self.emit(self.read_slot(first_addr, key=self.draw_key(first)))
                self.emit(self.read_slot(second_addr))
                self.emit(self.table_write_slot(second_seq))
                self.emit(self.read_slot(second_addr, key=self.draw_key(second)))
            elif not self.bus_queue and rng.randrange(40) == 0:
                # a table-write slot for another unit's tables
                seq = self.next_seq()
                foreign_unit = rng.choice([u for u in range(0, 9) if u != 1 + self.level])
                foreign_id = (foreign_unit << 4) | rng.randrange(4)
                self.bus_queue.append((None, rng.randrange(self.cfg["node_depth"]), foreign_id, seq))
                # this level's next commit already waits at its buffer heads as the slot passes
                addr = rng.choice(written)
                node = self.new_node()
                own_seq = self.commit(addr, node, self.new_children(node))
                self.drain_bus(lambda: self.read_slot(rng.choice(written)))
                self.emit(self.read_slot(addr))
                self.emit(self.table_write_slot(seq))
                self.emit(self.read_slot(addr))
                self.emit(self.read_slot(addr))
                self.emit(self.table_write_slot(own_seq))
                self.emit(self.read_slot(addr, key=self.draw_key(node)))
            elif not self.bus_queue and rng.randrange(12) == 0:
                addr = rng.choice(written)
                node = self.new_node()
                children = self.new_children(node)
                seq = self.commit(addr, node, children, self.random_action_entries(node, 1))
                self.drain_bus(lambda: self.read_slot(rng.choice(written)))
                self.emit(self.table_write_slot(seq))
            elif rng.randrange(3) == 0:
                self.emit(self.pass_slot())
            else:
                self.emit(self.read_slot(rng.choice(written)))

        # Drain the pipeline
        for _ in range(12):
            self.emit(self.idle_slot())


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cycles", type=int, default=1600)
    parser.add_argument("--out", default=os.path.join(ROOT, "dv", "tests", "cases"))
    args = parser.parse_args()
    header = (
        f"// generated by dv/unit/fixed_level/gen_fixed_level_cases.py --seed {args.seed} "
        f"--cycles {args.cycles}"
    )
    os.makedirs(args.out, exist_ok=True)
    for index, config in enumerate(CONFIGS):
        model = LevelModel(config, random.Random(args.seed * 100 + index))
        model.build(args.cycles)
        with open(os.path.join(args.out, f"fixed_level_{config['name']}_cycles.hex"), "w") as handle:
            handle.write(header + "\n")
            for cycle in model.cycles:
                handle.write(hex_line(CYCLE_RECORD, cycle) + "\n")
        with open(os.path.join(args.out, f"fixed_level_{config['name']}_posts.hex"), "w") as handle:
            handle.write(header + "\n")
            for post in model.posts:
                handle.write(hex_line(POST_RECORD, post) + "\n")
        counts = ", ".join(f"{name} {value}" for name, value in model.counts.items())
        print(f"{config['name']}: {len(model.cycles)} cycles, {len(model.posts)} writes, {counts}")


if __name__ == "__main__":
    main()
