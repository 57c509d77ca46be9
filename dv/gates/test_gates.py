# ============================================================================
# test_gates.py
# Top-level directed test on the synthesized netlist
# ============================================================================

import os
import pathlib
import re

from bench import Bench

# ----------------------------------------------------------------------------
# Cache lines from the netlist
# ----------------------------------------------------------------------------

# The netlist is flat, so the view that the RTL bench binds into utm_top is
# not there. The tag registers are found by name in the netlist text instead,
# and the data rows in the model of the one data macro. This module is loaded
# ahead of test_top, so that its tests read the cache through it. The d4l2
# build has fewer leaf blocks than cache lines, so synthesis removes the
# valid bits of lines that can never fill, and these read as 0.
TAG_REGISTER = re.compile(
    r"^\s*(\S+)\s+\\u_lcache\.u_tags\.(line_valid_q|line_block_q|line_dirty_q)\[(\d+)\]\S*\s+\(")
OUTPUT_PIN = re.compile(r"^\s*\.(Q|QN)\((\S+?)\)")
DATA_MACRO = re.compile(r"^\s*(fake\S+)\s+\\(u_lcache\.u_exec\.u_data_ram\.\S+)\s+\(")


class NetlistCache:
    """Bits of the leaf cache tags and the data macro of a flat netlist."""

    def __init__(self, path):
        self.bits = {"line_valid_q": {}, "line_block_q": {}, "line_dirty_q": {}}
        self.macros = []
        register = None
        for line in pathlib.Path(path).read_text().splitlines():
            match = TAG_REGISTER.match(line)
            if match:
                register = (match.group(2), int(match.group(3)))
                continue
            match = DATA_MACRO.match(line)
            if match:
                self.macros.append(match.group(2))
                continue
            if register is not None:
                match = OUTPUT_PIN.match(line)
                if match:
                    self.bits[register[0]][register[1]] = (match.group(2), match.group(1) == "QN")
                    register = None
        if len(self.macros) != 1:
            raise RuntimeError(f"expected one leaf cache data macro, found {self.macros}")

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
            net, inverted = bits[index]
            value = str(handle(dut, net).value).lower()
            if value in "01" and inverted:
                value = "1" if value == "0" else "0"
            text.append(value)
        return "".join(text)


def handle(parent, name):
    """A child by its name, escaped or not."""
    lookups = (lambda: parent[name], lambda: getattr(parent, name), lambda: parent[f"\\{name}\\"])
    for lookup in lookups:
        try:
            return lookup()
        except (AttributeError, KeyError, IndexError, TypeError):
            continue
    children = sorted(child._name for child in parent)
    raise RuntimeError(f"no object {name} under {parent._path}, which holds {children[:16]}")


def data_rows(dut):
    """The array of the data macro's model, wherever the simulator shows it."""
    # The instance name is escaped in the netlist, and its brackets would read
    # as indices unless the lookup is escaped too
    name = NETLIST.macros[0]
    try:
        macro = dut[f"\\{name}\\"]
    except (AttributeError, KeyError, IndexError, TypeError):
        macro = dut._id(name, extended=False)
    for path in (("u_model", "mem"), ("u_model.mem",), ("mem",)):
        scope = macro
        try:
            for part in path:
                scope = handle(scope, part)
            return scope
        except RuntimeError:
            continue
    return handle(handle(macro, "u_model"), "mem")


NETLIST = NetlistCache(os.environ["UTM_NETLIST"])


def cached_lines(self):
    geo = self.geo
    block_bits = (geo.levels - 1) * (geo.d.bit_length() - 1)
    valid = NETLIST.word(self.dut, "line_valid_q", geo.cache_blocks, absent="0")
    blocks = NETLIST.word(self.dut, "line_block_q", geo.cache_blocks * block_bits, absent="-")
    memory = data_rows(self.dut)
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
    return lines


Bench.cached_lines = cached_lines
