# ============================================================================
# test_gates.py
# Top-level directed test on the synthesized netlist
# ============================================================================

import os
import re

from cocotb.handle import ArrayObject, HierarchyObject

from bench import Bench

# ----------------------------------------------------------------------------
# Cache lines from the netlist
# ----------------------------------------------------------------------------

# The view that the RTL bench binds into utm_top is not in the netlist, so the
# tag registers and the data macro are found in the netlist text instead. The
# synthesis may keep the modules or flatten them, and a generate scope may
# have become part of an escaped instance name, so a path of the RTL is
# followed instance by instance, each matching a leading part of what is
# left. This module is loaded ahead of test_top, so that its tests read the
# cache through it. The d4l2 build has fewer leaf blocks than cache lines, so
# synthesis removes the valid bits of lines that can never fill, and these
# read as 0.
TAGS_PATH = "u_lcache.u_tags"
DATA_PATH = "u_lcache.u_exec.u_data_ram"
TAG_NAMES = ("line_valid_q", "line_block_q", "line_dirty_q")

MODULE = re.compile(r"^module\s+(\S+?)\s*\(")
INSTANCE = re.compile(r"^\s+(\S+)\s+(\\\S+|[A-Za-z_]\S*)\s+\($")
OUTPUT_PIN = re.compile(r"^\s*\.(Q|QN)\(")
TAG_REGISTER = re.compile(r"^(.*?)(" + "|".join(TAG_NAMES) + r")\[(\d+)\]\S*$")


class Instance:
    """One instance of the netlist: its cell or module, and the output pin of
    a tag register."""

    __slots__ = ("kind", "name", "escaped", "pin")

    def __init__(self, kind, name, escaped):
        self.kind = kind
        self.name = name
        self.escaped = escaped
        self.pin = None


class NetlistCache:
    """Tag registers and the data macro of the leaf cache in a netlist."""

    def __init__(self, path, top="utm_top"):
        self.modules = {}
        self._read(path)
        if top not in self.modules:
            raise RuntimeError(f"no module {top} in {path}")

        # tag registers: {name: {bit: (instance path, pin)}}
        scope, rest = self._descend([(top, None)], TAGS_PATH)
        prefix = f"{rest}." if rest else ""
        self.bits = {name: {} for name in TAG_NAMES}
        for instance in self.modules[scope[-1][0]]:
            match = TAG_REGISTER.match(instance.name)
            if not match or match.group(1) != prefix or instance.pin is None:
                continue
            self.bits[match.group(2)][int(match.group(3))] = (scope[1:] + [(None, instance)], instance.pin)

        # the data macro anywhere below the RAM wrapper
        scope, rest = self._descend([(top, None)], DATA_PATH)
        self.macros = list(self._macros(scope, f"{rest}." if rest else ""))
        if len(self.macros) != 1:
            names = [".".join(step[1].name for step in macro[1:]) for macro in self.macros]
            raise RuntimeError(f"expected one leaf cache data macro under {DATA_PATH}, found {names}")
        self.handles = {}

    # Netlist text
    def _read(self, path):
        module = None
        instances = None
        register = None
        with open(path) as text:
            for line in text:
                if line.startswith("module"):
                    match = MODULE.match(line)
                    if match:
                        module = match.group(1)
                        instances = self.modules.setdefault(module, [])
                    continue
                if instances is None:
                    continue
                match = INSTANCE.match(line)
                if match:
                    kind, name = match.groups()
                    escaped = name.startswith("\\")
                    register = None
                    # keep modules, macros and the tag registers, not every cell
                    tag = TAG_REGISTER.match(name[1:] if escaped else name)
                    if tag or not kind.endswith("_ASAP7_75t_R"):
                        instance = Instance(kind, name[1:] if escaped else name, escaped)
                        instances.append(instance)
                        register = instance if tag else None
                    continue
                if register is not None:
                    match = OUTPUT_PIN.match(line)
                    if match:
                        register.pin = match.group(1)
                        register = None

    # Instance path of an RTL path, and what is left of it
    def _descend(self, scope, path):
        rest = path
        while rest:
            module = scope[-1][0]
            best = None
            for instance in self.modules.get(module, ()):
                if instance.kind not in self.modules:
                    continue
                if rest == instance.name or rest.startswith(instance.name + "."):
                    if best is None or len(instance.name) > len(best.name):
                        best = instance
            if best is None:
                break
            scope = scope + [(best.kind, best)]
            rest = rest[len(best.name) + 1:]
        return scope, rest

    def _macros(self, scope, prefix=""):
        for instance in self.modules.get(scope[-1][0], ()):
            if not instance.name.startswith(prefix):
                continue
            if instance.kind in self.modules:
                yield from self._macros(scope + [(instance.kind, instance)])
            elif instance.kind.startswith("fake"):
                yield scope[1:] + [(instance.kind, instance)]

    # Simulator objects
    def handle(self, dut, steps):
        """The simulator's object of an instance path, looked up step by step
        and kept."""
        key = tuple(id(step[1]) for step in steps)
        if key in self.handles:
            return self.handles[key]
        scope = dut
        for _, instance in steps:
            scope = child_scope(scope, instance)
        self.handles[key] = scope
        return scope

    def word(self, dut, name, width, absent=None):
        """The register as a string of 0, 1 and x, bit 0 first. Bits that
        synthesis removed read as absent, or fail the check if it is None."""
        bits = self.bits[name]
        if not bits or max(bits) >= width:
            raise RuntimeError(f"{name}: bits {sorted(bits)[:4]}... in the netlist, width {width}")
        text = []
        for index in range(width):
            if index not in bits:
                if absent is None:
                    raise RuntimeError(f"{name}[{index}] is not in the netlist")
                text.append(absent)
                continue
            steps, pin = bits[index]
            cell = self.handle(dut, steps)
            value = str(child_value(cell, pin).value).lower()
            if value in "01" and pin == "QN":
                value = "1" if value == "0" else "0"
            text.append(value)
        return "".join(text)

    def data_rows(self, dut, rows, row_bits):
        """The row array of the data macro's model."""
        macro = self.handle(dut, self.macros[0])
        model = child_value(macro, "u_model", HierarchyObject)
        memory = child_value(model, "mem", ArrayObject)
        if len(memory) < rows or len(memory[0].value) != row_bits:
            raise RuntimeError(f"{memory._path}: {len(memory)} rows of {len(memory[0].value)} bits, "
                               f"expected {rows} of {row_bits}")
        return memory


# The simulator names an escaped instance either in its escaped form, with
# the backslash and the closing space, or plainly, and it takes the escaped
# form where the name holds an index. Under any other key cocotb takes the
# object for a generate array and shows nothing inside it, so only a plain
# scope is accepted.
def child_scope(parent, instance):
    keys = (f"\\{instance.name} ", instance.name) if instance.escaped else (instance.name,)
    for key in keys:
        found = lookup(parent, key)
        if type(found) is HierarchyObject:
            return found
    raise RuntimeError(f"no scope {instance.name} ({instance.kind}) under {parent._path}")


def child_value(parent, name, kind=None):
    found = lookup(parent, name)
    if found is None or (kind is not None and not isinstance(found, kind)):
        raise RuntimeError(f"no object {name} under {parent._path}: {type(found).__name__}")
    return found


def lookup(parent, key):
    try:
        return parent._get(key)
    except (AttributeError, KeyError, IndexError, TypeError, ValueError):
        return None


NETLIST = NetlistCache(os.environ["UTM_NETLIST"])


def cached_lines(self):
    geo = self.geo
    block_bits = (geo.levels - 1) * (geo.d.bit_length() - 1)
    valid = NETLIST.word(self.dut, "line_valid_q", geo.cache_blocks, absent="0")
    blocks = NETLIST.word(self.dut, "line_block_q", geo.cache_blocks * block_bits, absent="-")
    memory = NETLIST.data_rows(self.dut, geo.cache_blocks, 64 * geo.d)
    self.check(set(valid) <= {"0", "1"}, f"cache line valid bits {valid[::-1]}")
    lines = {}
    for line in range(geo.cache_blocks):
        if valid[line] != "1":
            continue
        block_text = blocks[line * block_bits:(line + 1) * block_bits][::-1]
        self.check(set(block_text) <= {"0", "1"}, f"cache line {line} holds block {block_text}")
        block = int(block_text, 2)
        row = str(memory[line].value)
        self.check(set(row) <= {"0", "1"}, f"cache line {line} of block {block} holds {row[:16]}...")
        self.check(block not in lines, f"block {block} valid in two cache lines")
        lines[block] = int(row, 2).to_bytes(geo.block_bytes, "little")
    self.log.info("netlist cache: blocks %s valid", sorted(lines))
    return lines


Bench.cached_lines = cached_lines
