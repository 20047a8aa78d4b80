#!/usr/bin/env python3
"""Update-walk stream generator for the fixed-level testbench.

Writes, per level under test, directed update passes on small hand-built nodes: the token and the
bound state from the level above, the allocator answers and amendments the testbench plays back,
lookups before, between and after write slots A and B, and the expected bound state, status,
block requests and frees. Expectations come from a walk model of the level written from the
update rules, on top of the table model of gen_fixed_level_cases.py.

    gen_fixed_level_walk_cases.py [--out DIR]
"""

import argparse
import bisect
import os
import random
import sys

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(ROOT, "dv", "builder"))
sys.path.insert(0, os.path.join(ROOT, "dv", "unit", "fixed_pe"))

import node_codec as codec  # noqa: E402
from gen_fixed_pe_cases import draw_node  # noqa: E402
from gen_fixed_level_cases import (  # noqa: E402
    ACTION,
    LEVEL_NONE,
    MEM_LENGTH,
    POST_RECORD,
    SLOT,
    SLOT_IDLE,
    SLOT_LOOKUP,
    SLOT_TOKEN_HIGH,
    SLOT_TOKEN_LOW,
    SLOT_WRITE_A,
    SLOT_WRITE_B,
    LevelModel,
    Node,
    hex_line,
    pack_struct,
)

CONFIGS = [
    {"name": "level1", "level": 1, "latency": 5, "node_depth": 32, "action_depth": 128},
    {"name": "level5", "level": 5, "latency": 6, "node_depth": 32, "action_depth": 128},
]

WALK_ADD, WALK_REPLACE, WALK_DELETE = 0, 1, 2
PATH_END, PATH_READ, PATH_CREATE = 0, 1, 2
ALLOC_GRANTED, ALLOC_EMPTY, ALLOC_WAIT, ALLOC_STALE = 0, 1, 2, 3
IPV4_SCALE = 96

TOKEN = [
    ("valid", 1),
    ("op", 2),
    ("seq", 32),
    ("vrf", 12),
    ("family", 1),
    ("low_bound", 128),
    ("high_bound", 128),
    ("high_is_top", 1),
    ("length", 8),
    ("action", 20),
    ("replacement_valid", 1),
    ("replacement_length", 8),
    ("replacement_action", 20),
]
BOUND = [
    ("present", 1),
    ("path", 2),
    ("node", 16),
    ("remembered_len", 8),
    ("found", 1),
    ("placed", 1),
]
TAG = [("level", 2), ("parent", 20), ("position", 2), ("seq", 32)]
STATUS = [("ecc_abort", 1), ("rebuild", 1), ("bad", 1), ("retry", 1), ("no_root", 1)]

WALK_RECORD = [
    ("post_valid", 1),
    ("post_index", 15),
    ("slot", sum(w for _, w in SLOT)),
    ("inject_valid", 1),
    ("inject_mem", 2),
    ("inject_addr", 16),
    ("inject_bit0", 10),
    ("inject_bit1", 10),
    ("inject_double", 1),
    ("token", sum(w for _, w in TOKEN)),
    ("start", 1),
    ("drop", 1),
    ("prev_high", sum(w for _, w in BOUND)),
    ("prev_low", sum(w for _, w in BOUND)),
    ("amend_low", 1),
    ("amend_high", 1),
    ("answer_push", 1),
    ("answer", 2),
    ("answer_block", 13),
    ("exp_slot", sum(w for _, w in SLOT)),
    ("exp_action", sum(w for _, w in ACTION)),
    ("exp_corrected", 2),
    ("exp_uncorrectable", 2),
    ("check_bound", 1),
    ("check_node_high", 1),
    ("check_node_low", 1),
    ("exp_high", sum(w for _, w in BOUND)),
    ("exp_low", sum(w for _, w in BOUND)),
    ("check_status", 1),
    ("exp_status", sum(w for _, w in STATUS)),
    ("request_push", 1),
    ("exp_request", sum(w for _, w in TAG)),
    ("free_push", 1),
    ("exp_free_block", 13),
    ("exp_free_tag", sum(w for _, w in TAG)),
    ("end_of_case", 1),
]


def v4(text):
    """IPv4 dotted quad in the 128-bit key layout."""
    value = 0
    for part in text.split("."):
        value = (value << 8) | int(part)
    return value << IPV4_SCALE


def bound_state(present=0, path=0, node=0, remembered_len=0, found=0, placed=0):
    return {
        "present": present,
        "path": path,
        "node": node,
        "remembered_len": remembered_len,
        "found": found,
        "placed": placed,
    }


def token(op, low, high, length, action=0, top=0, replacement=None, seq=0x100):
    return {
        "valid": 1,
        "op": op,
        "seq": seq,
        "vrf": 7,
        "family": 0,
        "low_bound": low,
        "high_bound": high,
        "high_is_top": top,
        "length": length,
        "action": action,
        "replacement_valid": int(replacement is not None),
        "replacement_length": replacement[0] if replacement else 0,
        "replacement_action": replacement[1] if replacement else 0,
    }


class WalkModel(LevelModel):
    """Table model of one level plus the update walk of one token at a time."""

    def __init__(self, config):
        super().__init__(config, random.Random(1))
        self.pending = {0: {}, 1: {}}
        self.token = token(WALK_ADD, 0, 0, 0)
        self.token["valid"] = 0
        self.prev = [bound_state(), bound_state()]
        self.idle_token = dict(self.token)
        self.reset_walk_fields()
        self.counts.update({"passes": 0, "changed nodes": 0, "requests": 0, "frees": 0,
                            "bound checks": 0})

    def reset_walk_fields(self):
        self.fields = {
            "start": 0,
            "drop": 0,
            "amend_low": 0,
            "amend_high": 0,
            "answer_push": 0,
            "answer": 0,
            "answer_block": 0,
            "check_bound": 0,
            "check_node_high": 0,
            "check_node_low": 0,
            "exp_high": 0,
            "exp_low": 0,
            "check_status": 0,
            "exp_status": 0,
            "request_push": 0,
            "exp_request": 0,
            "free_push": 0,
            "exp_free_block": 0,
            "exp_free_tag": 0,
            "end_of_case": 0,
        }

    # Slots ---------------------------------------------------------------------------------------

    def plain_slot(self, kind, key=0, addr=0, level=None, top=0):
        self.tag += 1
        return {
            "kind": kind,
            "seq": 0,
            "vrf": 7,
            "family": 0,
            "key": key,
            "hash": 0,
            "tag": self.tag & 0xFFFF,
            "next_level": self.level if level is None else level,
            "next_addr": addr,
            "match_len": 0,
            "match_action": 0,
            "matched": 0,
            "default_hit": 0,
            "error": 0,
            "top": top,
        }

    def idle(self):
        return self.plain_slot(SLOT_IDLE, level=LEVEL_NONE)

    def evaluate(self, slot, prev_action):
        if slot["kind"] in (SLOT_WRITE_A, SLOT_WRITE_B):
            self.apply_pending(0 if slot["kind"] == SLOT_WRITE_A else 1)
        return super().evaluate(slot, prev_action)

    def emit(self, slot, inject=None):
        post_valid = 0
        post_index = 0
        if self.bus_queue:
            mem, addr, value, seq = self.bus_queue.pop(0)
            post_valid = 1
            post_index = len(self.posts)
            self.buffers[mem].append((seq, addr, value))
            if len(self.buffers[mem]) > 4:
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
        out, action, _, corrected, uncorrectable = self.evaluate(slot, prev_action)
        record = {
            "post_valid": post_valid,
            "post_index": post_index,
            "slot": pack_struct(SLOT, slot),
            "inject_valid": int(inject is not None),
            "inject_mem": inject[0] if inject else 0,
            "inject_addr": inject[1] if inject else 0,
            "inject_bit0": inject[2][0] if inject else 0,
            "inject_bit1": inject[2][1] if inject else 0,
            "inject_double": int(inject[3]) if inject else 0,
            "token": pack_struct(TOKEN, self.token),
            "prev_high": pack_struct(BOUND, self.prev[1]),
            "prev_low": pack_struct(BOUND, self.prev[0]),
            "exp_slot": pack_struct(SLOT, out),
            "exp_action": pack_struct(ACTION, action),
            "exp_corrected": corrected,
            "exp_uncorrectable": uncorrectable,
        }
        record.update(self.fields)
        self.cycles.append(record)
        self.reset_walk_fields()

    # Tables --------------------------------------------------------------------------------------

    def load(self, addr, bounds, lo, hi, lengths, slots, action_base, actions, ext=None,
             fields=None, scale=IPV4_SCALE):
        if fields is None:
            fields = codec.fit_node(bounds, lo, hi)
        assert fields is not None
        fields = dict(fields)
        fields["child_base"] = 16 + addr
        fields["action_base"] = action_base
        blocks, occupancy = ext if ext else ([0] * 4, [0] * 4)
        node = Node(fields, list(bounds), lo, hi, scale, (list(blocks), list(occupancy)))
        lengths = list(lengths) + [0] * (codec.MAX_CHILDREN - len(lengths))
        slots = list(slots) + [0] * (codec.MAX_CHILDREN - len(slots))
        entries = [(action_base + index, value) for index, value in enumerate(actions)]
        # A table-write slot pops one entry per table, so each action gets its own slot
        for start in range(max(1, len(entries))):
            seq = self.commit(addr, node if start == 0 else None,
                              (lengths, slots) if start == 0 else None, entries[start:start + 1])
            self.drain_bus(self.idle)
            self.emit(self.plain_slot(6, level=LEVEL_NONE) | {"seq": seq})
        for _ in range(4):
            self.emit(self.idle())

    def child_keys(self, addr):
        node = self.node[addr]
        return [node.lo] + list(node.bounds)

    def lookups(self, addrs):
        for addr in addrs:
            for key in self.child_keys(addr):
                self.emit(self.plain_slot(SLOT_LOOKUP, key=key, addr=addr))

    # Walk model ----------------------------------------------------------------------------------

    def apply_pending(self, entry):
        pending = self.pending[entry]
        if "child" in pending:
            addr, lengths, slots = pending["child"]
            self.length[addr] = list(lengths)
            self.pointer[addr] = list(slots)
            self.corrupt.pop((MEM_LENGTH, addr), None)
            self.corrupt.pop((MEM_LENGTH + 1, addr), None)
        if "action" in pending:
            addr, value = pending["action"]
            self.action[addr] = value
        if "leaf" in pending:
            addr, blocks, occupancy = pending["leaf"]
            old = self.node[addr]
            self.node[addr] = Node(old.fields, old.bounds, old.lo, old.hi, old.scale,
                                   (list(blocks), list(occupancy)))
            self.corrupt.pop((0, addr), None)
        self.pending[entry] = {}

    def store(self, tok, addr, members, remembered):
        """Storing rule on one node; returns new lengths, slots and the action write or None."""
        node = self.node[addr]
        count = len(node.bounds)
        lengths = list(self.length[addr])
        slots = list(self.pointer[addr])
        length = tok["length"]
        written = set()
        repointed = set()
        for child in members:
            stored = lengths[child]
            if tok["op"] == WALK_ADD:
                if stored <= length and remembered < length:
                    lengths[child] = length
                    written.add(child)
                    repointed.add(child)
            elif tok["op"] == WALK_REPLACE:
                if stored == length:
                    repointed.add(child)
            elif stored == length:
                written.add(child)
                if tok["replacement_valid"] and remembered < tok["replacement_length"]:
                    lengths[child] = tok["replacement_length"]
                    repointed.add(child)
                else:
                    lengths[child] = 0
        if not written and not repointed:
            return None
        survivors = [c for c in range(count + 1)
                     if c not in written and c not in repointed and self.length[addr][c] != 0]
        used = {self.pointer[addr][c] for c in survivors}
        free = min(k for k in range(count + 1) if k not in used)
        action = None
        if repointed:
            for child in repointed:
                slots[child] = free
            value = tok["replacement_action"] if tok["op"] == WALK_DELETE else tok["action"]
            action = (node.fields["action_base"] + free, value)
        return lengths, slots, action

    def walk(self, tok, prev, reads, answers=(), error_low=False):
        """One pass at this level. reads[b] is (addr, key) or None. Returns expectations."""
        status = {"ecc_abort": 0, "rebuild": 0, "bad": 0, "retry": 0, "no_root": 0}
        info = [None, None]
        for b in (0, 1):
            if reads[b] is None:
                continue
            addr, key = reads[b]
            node = self.node[addr]
            branch = bisect.bisect_right(node.bounds, key)
            eq_left = branch > 0 and node.bounds[branch - 1] == key
            if b == 0:
                found = prev[0]["found"] or tok["low_bound"] == 0 or eq_left
            else:
                found = prev[1]["found"] or tok["high_is_top"] or eq_left
            error = any(self.corrupt.get((mem, addr)) == "double" for mem in (0, 1, 2))
            info[b] = {"addr": addr, "branch": branch, "found": int(bool(found)),
                       "count": len(node.bounds), "error": error}
        errors = any(i and i["error"] for i in info)
        if self.leaf and info[0] is None:
            status["no_root"] = 1
        if errors:
            status["ecc_abort"] = 1
        change = tok["valid"] and tok["length"] != 0 and not errors
        same = info[0] and info[1] and info[0]["addr"] == info[1]["addr"]

        # Update sets per node
        nodes = {}
        if info[0]:
            first = info[0]["branch"] + (0 if info[0]["found"] else 1)
            if same:
                end = info[1]["count"] + 1 if tok["high_is_top"] else info[1]["branch"]
            else:
                end = info[0]["count"] + 1
            nodes[0] = (info[0]["addr"], range(first, end), prev[0]["remembered_len"])
        if info[1] and not same:
            end = info[1]["count"] + 1 if tok["high_is_top"] else info[1]["branch"]
            nodes[1] = (info[1]["addr"], range(0, end), prev[1]["remembered_len"])

        results = {}
        for entry, (addr, members, remembered) in nodes.items():
            result = self.store(tok, addr, members, remembered) if change else None
            results[entry] = result
            if result is not None:
                self.counts["changed nodes"] += 1
                self.pending[entry]["child"] = (addr, result[0], result[1])
                if result[2] is not None:
                    self.pending[entry]["action"] = result[2]

        # Bounds for the level below
        out = [bound_state(**prev[0]), bound_state(**prev[1])]
        # Spare level 1 is reached only from a leaf read, so a bound that skips the leaf ends
        if self.leaf:
            for b in (0, 1):
                if not info[b]:
                    out[b]["path"] = PATH_END
        check_node = [0, 0]
        for b in (0, 1):
            if not info[b]:
                continue
            entry = 0 if (b == 0 or same) else 1
            addr = info[b]["addr"]
            result = results.get(entry)
            lengths = result[0] if result else self.length[addr]
            out[b] = bound_state(present=1, path=PATH_READ, node=0,
                                 remembered_len=max(prev[b]["remembered_len"],
                                                    lengths[info[b]["branch"]]),
                                 found=info[b]["found"], placed=prev[b]["placed"])
            if info[b]["error"]:
                out[b]["path"] = PATH_END

        requests = []
        if self.leaf:
            answers = list(answers)
            images = {}
            granted = {}
            for b in (0, 1):
                if not info[b]:
                    continue
                entry = 0 if (b == 0 or same) else 1
                addr = info[b]["addr"]
                node = self.node[addr]
                if entry not in images:
                    images[entry] = [list(node.blocks), list(node.occupancy)]
                j = info[b]["branch"]
                position, offset = j // 8, j % 8
                occupied = (node.occupancy[position] >> offset) & 1
                path = PATH_END
                block = node.blocks[position]
                check_node[b] = 1
                if info[b]["error"]:
                    check_node[b] = 0
                elif occupied:
                    path = PATH_READ
                elif info[b]["found"] or not change:
                    check_node[b] = 0
                elif tok["op"] != WALK_ADD:
                    status["bad"] = 1
                    check_node[b] = 0
                else:
                    path = PATH_CREATE
                    images[entry][1][position] |= 1 << offset
                    if node.occupancy[position] == 0:
                        key = (addr, position)
                        if key not in granted:
                            requests.append({"level": 1, "parent": addr, "position": position,
                                             "seq": tok["seq"]})
                            answer, answer_block = answers.pop(0)
                            granted[key] = (answer, answer_block)
                            if answer == ALLOC_GRANTED:
                                images[entry][0][position] = answer_block
                            elif answer == ALLOC_EMPTY:
                                status["rebuild"] = 1
                            else:
                                status["retry"] = 1
                        answer, block = granted[key]
                        if answer != ALLOC_GRANTED:
                            check_node[b] = 0
                out[b]["path"] = path
                out[b]["node"] = block * 8 + offset if check_node[b] else 0
            for entry, (blocks, occupancy) in images.items():
                addr = info[0 if entry == 0 else 1]["addr"]
                if (blocks, occupancy) != [self.node[addr].blocks, self.node[addr].occupancy]:
                    self.pending[entry]["leaf"] = (addr, blocks, occupancy)
            self.leaf_images = images
            self.leaf_info = info
            self.leaf_same = same
        return out, check_node, status, requests

    def amend(self, b, tok):
        """Spare level 1 reports the bound's node empty; returns the expected free or None."""
        entry = 0 if (b == 0 or self.leaf_same) else 1
        addr = self.leaf_info[b]["addr"]
        j = self.leaf_info[b]["branch"]
        position, offset = j // 8, j % 8
        if "leaf" in self.pending[entry]:
            _, blocks, occupancy = self.pending[entry]["leaf"]
        else:
            blocks, occupancy = list(self.node[addr].blocks), list(self.node[addr].occupancy)
        blocks, occupancy = list(blocks), list(occupancy)
        if not (occupancy[position] >> offset) & 1:
            return None
        occupancy[position] &= ~(1 << offset)
        free = None
        if occupancy[position] == 0:
            free = (blocks[position], {"level": 1, "parent": addr, "position": position,
                                       "seq": tok["seq"]})
            blocks[position] = 0
        self.pending[entry]["leaf"] = (addr, blocks, occupancy)
        return free

    # One pass --------------------------------------------------------------------------------------

    def run_pass(self, tok, prev, reads, answers=(), amends=(), finish="write", slots=None):
        """Start, token slots, judge, checks, optional amendments, then writes or drop."""
        self.counts["passes"] += 1
        if not self.leaf:
            answers = ()
        latency = self.cfg["latency"]
        self.token = tok
        self.prev = prev
        self.fields["start"] = 1
        self.pending = {0: {}, 1: {}}
        self.emit(self.idle())

        out, check_node, status, requests = self.walk(tok, prev, reads, answers)
        self.counts["requests"] += len(requests)
        # Answers are played back in request order
        for answer, block in list(answers)[:len(requests)]:
            self.fields["answer_push"] = 1
            self.fields["answer"] = answer
            self.fields["answer_block"] = block
            self.emit(self.idle())

        low_line = len(self.cycles)
        if slots is not None:
            self.emit(slots[0])
            self.emit(slots[1])
        else:
            addr, key = reads[0]
            self.emit(self.plain_slot(SLOT_TOKEN_LOW, key=key, addr=addr))
            addr, key = reads[1]
            self.emit(self.plain_slot(SLOT_TOKEN_HIGH, key=key, addr=addr, top=tok["high_is_top"]))
        for index, request in enumerate(requests):
            self.fields["request_push"] = 1
            self.fields["exp_request"] = pack_struct(TAG, request)
            self.emit(self.idle())

        # Bound state is due four cycles after the judge, which is the cycle after the high
        # bound's walk info
        check_line = low_line + 1 + latency + 1 + 4
        while len(self.cycles) < check_line:
            self.emit(self.idle())
        self.counts["bound checks"] += 1
        self.fields["check_bound"] = 1
        self.fields["check_node_low"] = check_node[0]
        self.fields["check_node_high"] = check_node[1]
        self.fields["exp_low"] = pack_struct(BOUND, out[0])
        self.fields["exp_high"] = pack_struct(BOUND, out[1])
        self.emit(self.idle())
        for _ in range(4):
            self.emit(self.idle())

        # An amendment names one bound, or both in the same cycle
        for amend in amends:
            bounds = amend if isinstance(amend, tuple) else (amend,)
            frees = []
            for b in bounds:
                self.fields["amend_low" if b == 0 else "amend_high"] = 1
                frees.append(self.amend(b, tok))
            self.emit(self.idle())
            for free in frees:
                if free is not None:
                    self.counts["frees"] += 1
                    self.fields["free_push"] = 1
                    self.fields["exp_free_block"] = free[0]
                    self.fields["exp_free_tag"] = pack_struct(TAG, free[1])
                self.emit(self.idle())
            for _ in range(3):
                self.emit(self.idle())

        self.fields["check_status"] = 1
        self.fields["exp_status"] = pack_struct(STATUS, status)
        self.emit(self.idle())

        touched = sorted({r[0] for r in reads if r})
        self.lookups(touched)
        if finish == "drop":
            self.fields["drop"] = 1
            self.pending = {0: {}, 1: {}}
            self.emit(self.idle())
        self.emit(self.plain_slot(SLOT_WRITE_A, level=LEVEL_NONE))
        self.lookups(touched)
        self.emit(self.plain_slot(SLOT_WRITE_B, level=LEVEL_NONE))
        self.lookups(touched)
        for _ in range(latency + 4):
            self.emit(self.idle())
        self.fields["end_of_case"] = 1
        self.emit(self.idle())
        self.token = dict(self.idle_token)
        self.prev = [bound_state(), bound_state()]


# Scenarios -----------------------------------------------------------------------------------------


def common_passes(model):
    """Update sets, storing rule rows, the free-slot case, replace, error and drop."""
    P = bound_state
    # Node 3: four /24 children of 10.0.0.0/22 on slot 0, and the rest of the /21 empty
    model.load(3, [v4("10.0.1.0"), v4("10.0.2.0"), v4("10.0.3.0"), v4("10.0.4.0")],
               v4("10.0.0.0"), v4("10.0.8.0"), [22, 22, 22, 22, 0], [0, 0, 0, 0, 0], 8,
               [0x22222, 0x33333, 0x44444, 0x55555, 0x66666])

    # Same node: add 10.0.3.0/24, then 10.0.2.0/23 must take slot 2
    model.run_pass(token(WALK_ADD, v4("10.0.3.0"), v4("10.0.4.0"), 24, 0xA0024),
                   [P(), P()], [(3, v4("10.0.3.0")), (3, v4("10.0.4.0"))])
    model.run_pass(token(WALK_ADD, v4("10.0.2.0"), v4("10.0.4.0"), 23, 0xA0023),
                   [P(), P()], [(3, v4("10.0.2.0")), (3, v4("10.0.4.0"))])

    # Add with a longer remembered length changes nothing
    model.run_pass(token(WALK_ADD, v4("10.0.0.0"), v4("10.0.2.0"), 23, 0xA1023),
                   [P(remembered_len=24, found=1), P(remembered_len=24)],
                   [(3, v4("10.0.0.0")), (3, v4("10.0.2.0"))])

    # Replace the /23's action: both /23 children move to one new slot, lengths stay
    model.run_pass(token(WALK_REPLACE, v4("10.0.2.0"), v4("10.0.4.0"), 23, 0xB0023),
                   [P(), P()], [(3, v4("10.0.2.0")), (3, v4("10.0.4.0"))])

    # Delete the /23 with the /22 as replacement, then the /24 without one
    model.run_pass(token(WALK_DELETE, v4("10.0.2.0"), v4("10.0.4.0"), 23,
                         replacement=(22, 0xC0022)),
                   [P(remembered_len=8), P(remembered_len=8)],
                   [(3, v4("10.0.2.0")), (3, v4("10.0.4.0"))])
    model.run_pass(token(WALK_DELETE, v4("10.0.3.0"), v4("10.0.4.0"), 24),
                   [P(), P()], [(3, v4("10.0.3.0")), (3, v4("10.0.4.0"))])
    # Delete whose replacement is shorter than the remembered length
    model.run_pass(token(WALK_DELETE, v4("10.0.0.0"), v4("10.0.4.0"), 22,
                         replacement=(16, 0xC0016)),
                   [P(remembered_len=20, found=1), P(remembered_len=20)],
                   [(3, v4("10.0.0.0")), (3, v4("10.0.4.0"))])

    # Low only and high only: 10.0.4.0/22 across nodes 4 and 5
    model.load(4, [v4("10.1.2.0"), v4("10.1.4.0"), v4("10.1.5.0")], v4("10.1.0.0"),
               v4("10.1.6.0"), [16, 16, 24, 30], [0, 0, 1, 2], 40, [0x10, 0x11, 0x12])
    model.load(5, [v4("10.1.7.0"), v4("10.1.8.0"), v4("10.1.10.0")], v4("10.1.6.0"),
               v4("10.1.12.0"), [16, 0, 16, 16], [1, 0, 1, 1], 60, [0x20, 0x21])
    model.run_pass(token(WALK_ADD, v4("10.1.4.0"), v4("10.1.8.0"), 22, 0xD0022),
                   [P(remembered_len=16), P(remembered_len=16)],
                   [(4, v4("10.1.4.0")), (5, v4("10.1.8.0"))])
    # Low bound inside a child (not exact) and high bound inside a child
    model.run_pass(token(WALK_ADD, v4("10.1.2.128"), v4("10.1.9.0"), 25, 0xD0025),
                   [P(remembered_len=16), P(remembered_len=16)],
                   [(4, v4("10.1.2.128")), (5, v4("10.1.9.0"))],
                   answers=[(ALLOC_GRANTED, 11), (ALLOC_GRANTED, 12)])
    # Found above: the low bound starts node 4, the high bound starts node 5
    model.run_pass(token(WALK_ADD, v4("10.1.0.0"), v4("10.1.6.0"), 21, 0xD0021),
                   [P(remembered_len=16, found=1), P(remembered_len=16, found=1)],
                   [(4, v4("10.1.0.0")), (5, v4("10.1.6.0"))])

    # Top high bound on node 5
    model.run_pass(token(WALK_ADD, v4("10.1.8.0"), (1 << 128) - 1, 20, 0xE0020, top=1),
                   [P(remembered_len=1), P(remembered_len=1, found=1)],
                   [(5, v4("10.1.8.0")), (5, v4("10.1.11.255"))])

    # Uncorrectable read of the token's node: nothing is parked
    model.emit(model.idle(), inject=(MEM_LENGTH, 3, model.fault_bits(MEM_LENGTH, True), True))
    model.run_pass(token(WALK_ADD, v4("10.0.1.0"), v4("10.0.2.0"), 24, 0xF0024),
                   [P(), P()], [(3, v4("10.0.1.0")), (3, v4("10.0.2.0"))])
    model.load(3, [v4("10.0.1.0"), v4("10.0.2.0"), v4("10.0.3.0"), v4("10.0.4.0")],
               v4("10.0.0.0"), v4("10.0.8.0"), [22, 22, 22, 22, 0], [0, 0, 0, 0, 0], 8,
               [0x22222])

    # Dropped pass
    model.run_pass(token(WALK_ADD, v4("10.0.1.0"), v4("10.0.2.0"), 24, 0xF1024),
                   [P(), P()], [(3, v4("10.0.1.0")), (3, v4("10.0.2.0"))], finish="drop")

    # Length 0 changes nothing
    model.run_pass(token(WALK_ADD, v4("10.0.1.0"), v4("10.0.2.0"), 0, 0xF2000),
                   [P(), P()], [(3, v4("10.0.1.0")), (3, v4("10.0.2.0"))])


def leaf_passes(model):
    """Spare paths, block requests and answers, amendments, bad command and no root."""
    P = bound_state
    # Node 8: children 0..8, with pointer 0 empty and pointer 1 holding block 300 (bit 1 set)
    bounds = [v4("10.2.%d.0" % i) for i in range(1, 10)]
    model.load(8, bounds, v4("10.2.0.0"), v4("10.2.16.0"), [16] * 10, [0] * 10, 70, [0x70],
               ext=([0, 300, 0, 0], [0, 0x02, 0, 0]))
    model.load(9, [v4("10.3.4.0")], v4("10.3.0.0"), v4("10.3.8.0"), [8, 8], [0, 0], 100,
               [0x90])
    model.load(10, [v4("10.4.4.0")], v4("10.4.0.0"), v4("10.4.8.0"), [8, 8], [0, 0], 110,
               [0xA0])

    # Both bounds new under pointer 0 of one leaf: one request, one grant
    model.run_pass(token(WALK_ADD, v4("10.2.2.128"), v4("10.2.3.128"), 25, 0x12025),
                   [P(remembered_len=16), P(remembered_len=16)],
                   [(8, v4("10.2.2.128")), (8, v4("10.2.3.128"))],
                   answers=[(ALLOC_GRANTED, 77)])
    # New bound under a set bit reads it, and one under a used pointer creates without a request
    model.run_pass(token(WALK_ADD, v4("10.2.8.64"), v4("10.2.9.128"), 26, 0x12026),
                   [P(remembered_len=16), P(remembered_len=16)],
                   [(8, v4("10.2.8.64")), (8, v4("10.2.9.128"))])
    # Found bounds: the low one on a set bit reads, the high one on a clear bit ends
    model.run_pass(token(WALK_ADD, v4("10.2.2.0"), v4("10.2.5.0"), 22, 0x12022),
                   [P(remembered_len=16), P(remembered_len=16)],
                   [(8, v4("10.2.2.0")), (8, v4("10.2.5.0"))])
    # Delete whose low bound ends unfound is a bad command
    model.run_pass(token(WALK_DELETE, v4("10.2.4.128"), v4("10.2.5.0"), 25),
                   [P(remembered_len=16), P(remembered_len=16)],
                   [(8, v4("10.2.4.128")), (8, v4("10.2.5.0"))])
    # Allocator answers: empty, then wait, on two leaves
    model.run_pass(token(WALK_ADD, v4("10.3.1.0"), v4("10.4.1.0"), 24, 0x12024),
                   [P(remembered_len=8), P(remembered_len=8)],
                   [(9, v4("10.3.1.0")), (10, v4("10.4.1.0"))],
                   answers=[(ALLOC_EMPTY, 0), (ALLOC_WAIT, 0)], finish="drop")
    model.run_pass(token(WALK_ADD, v4("10.3.1.0"), v4("10.4.1.0"), 24, 0x12124),
                   [P(remembered_len=8), P(remembered_len=8)],
                   [(9, v4("10.3.1.0")), (10, v4("10.4.1.0"))],
                   answers=[(ALLOC_GRANTED, 500), (ALLOC_STALE, 0)], finish="drop")
    # Amendments: the low bound's node empties a pointer that then goes free, the high one not
    model.run_pass(token(WALK_DELETE, v4("10.2.2.128"), v4("10.2.3.64"), 16,
                         replacement=(8, 0x88)),
                   [P(remembered_len=0), P(remembered_len=0)],
                   [(8, v4("10.2.2.128")), (8, v4("10.2.3.64"))], amends=[0, 1])
    # Replace inserts nothing, so an unfound bound at a clear bit is a bad command
    model.run_pass(token(WALK_REPLACE, v4("10.2.6.128"), v4("10.2.7.0"), 25, 0x14025),
                   [P(remembered_len=16), P(remembered_len=16)],
                   [(8, v4("10.2.6.128")), (8, v4("10.2.7.0"))], finish="drop")
    # New spare nodes under two leaves, then both emptied in the same cycle: two frees
    model.run_pass(token(WALK_ADD, v4("10.3.5.0"), v4("10.4.2.0"), 24, 0x15024),
                   [P(remembered_len=8), P(remembered_len=8)],
                   [(9, v4("10.3.5.0")), (10, v4("10.4.2.0"))],
                   answers=[(ALLOC_GRANTED, 600), (ALLOC_GRANTED, 601)])
    model.run_pass(token(WALK_DELETE, v4("10.3.5.0"), v4("10.4.2.0"), 24),
                   [P(remembered_len=8), P(remembered_len=8)],
                   [(9, v4("10.3.5.0")), (10, v4("10.4.2.0"))], amends=[(0, 1)])
    # No root: the token slots pass without reading the leaf level, still carrying the
    # head's PathRead, and both bounds must leave the leaf level ending
    slots = (model.plain_slot(SLOT_TOKEN_LOW, key=v4("10.9.0.0"), level=LEVEL_NONE),
             model.plain_slot(SLOT_TOKEN_HIGH, key=v4("10.9.1.0"), level=LEVEL_NONE))
    model.run_pass(token(WALK_ADD, v4("10.9.0.0"), v4("10.9.1.0"), 24, 0x13024),
                   [P(path=PATH_READ, found=1, remembered_len=3), P(path=PATH_READ)], [None, None],
                   slots=slots)
    # The same for a /0, which a missing root does not fail
    slots = (model.plain_slot(SLOT_TOKEN_LOW, key=0, level=LEVEL_NONE),
             model.plain_slot(SLOT_TOKEN_HIGH, key=v4("255.255.255.255"), level=LEVEL_NONE, top=1))
    model.run_pass(token(WALK_ADD, 0, v4("255.255.255.255"), 0, 0x13000, top=1),
                   [P(path=PATH_READ, found=1), P(path=PATH_READ, found=1)], [None, None],
                   slots=slots)


def random_passes(model, rng, passes):
    """Random nodes and tokens: both bounds in one node or in two, every operation."""
    P = bound_state
    depth = model.cfg["node_depth"]
    for index in range(passes):
        addrs = rng.sample(range(16, depth), 2)
        for addr in addrs:
            scale, lo, hi, bounds, fields = draw_node(rng)
            children = len(bounds) + 1
            lengths = [rng.choice([0, rng.randrange(1, 33), rng.randrange(1, 129)])
                       for _ in range(children)]
            slots = [rng.randrange(children) for _ in range(children)]
            actions = [rng.randrange(1 << 20) for _ in range(children)]
            ext = ([rng.randrange(1 << 13) for _ in range(4)],
                   [rng.choice([0, 0, rng.randrange(256)]) for _ in range(4)])
            model.load(addr, bounds, lo, hi, lengths, slots, (addr - 16) * 32 % 96, actions,
                       ext=ext, fields=fields, scale=scale)
        nodes = [model.node[a] for a in addrs]

        def key_in(node):
            return model.draw_key(node)

        same = rng.randrange(2) == 0
        top = rng.randrange(6) == 0
        if same:
            keys = sorted({key_in(nodes[0]) for _ in range(2)})
            if len(keys) < 2:
                keys = [nodes[0].lo, nodes[0].hi - (1 << nodes[0].scale)]
            reads = [(addrs[0], keys[0]), (addrs[0], keys[1])]
        else:
            reads = [(addrs[0], key_in(nodes[0])), (addrs[1], key_in(nodes[1]))]
        if top:
            high_node = model.node[reads[1][0]]
            reads[1] = (reads[1][0], high_node.hi - (1 << high_node.scale))
        stored = [model.length[reads[0][0]][c] for c in range(len(nodes[0].bounds) + 1)]
        length = rng.choice([rng.randrange(1, 129), rng.choice(stored) or 1])
        op = rng.choice([WALK_ADD, WALK_ADD, WALK_ADD, WALK_REPLACE, WALK_DELETE, WALK_DELETE])
        replacement = None
        if op == WALK_DELETE and rng.randrange(3):
            replacement = (rng.randrange(0, 129), rng.randrange(1 << 20))
        tok = token(op, reads[0][1], reads[1][1], length, rng.randrange(1 << 20), top=int(top),
                    replacement=replacement, seq=0x2000 + index)
        prev = [P(remembered_len=rng.choice([0, 0, rng.randrange(0, 64)]),
                  found=int(rng.randrange(4) == 0)),
                P(remembered_len=rng.choice([0, 0, rng.randrange(0, 64)]),
                  found=int(top or rng.randrange(4) == 0))]
        answers = [(rng.choice([ALLOC_GRANTED, ALLOC_GRANTED, ALLOC_GRANTED, ALLOC_EMPTY,
                                ALLOC_WAIT, ALLOC_STALE]), rng.randrange(1 << 13))
                   for _ in range(2)]
        model.run_pass(tok, prev, reads, answers=answers,
                       finish="drop" if rng.randrange(5) == 0 else "write")


def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--out", default=os.path.join(ROOT, "dv", "tests", "cases"))
    args = parser.parse_args()
    header = "// generated by dv/unit/fixed_level/gen_fixed_level_walk_cases.py"
    os.makedirs(args.out, exist_ok=True)
    for config in CONFIGS:
        model = WalkModel(config)
        for _ in range(8):
            model.emit(model.idle())
        common_passes(model)
        if model.leaf:
            leaf_passes(model)
        random_passes(model, random.Random(7 + config["level"]), 40)
        for _ in range(16):
            model.emit(model.idle())
        name = config["name"]
        with open(os.path.join(args.out, f"fixed_level_{name}_walk_cycles.hex"), "w") as handle:
            handle.write(header + "\n")
            for cycle in model.cycles:
                handle.write(hex_line(WALK_RECORD, cycle) + "\n")
        with open(os.path.join(args.out, f"fixed_level_{name}_walk_posts.hex"), "w") as handle:
            handle.write(header + "\n")
            for post in model.posts:
                handle.write(hex_line(POST_RECORD, post) + "\n")
        counts = ", ".join(f"{key} {value}" for key, value in model.counts.items())
        print(f"{name}: {len(model.cycles)} cycles, {len(model.posts)} writes, {counts}")


if __name__ == "__main__":
    main()
