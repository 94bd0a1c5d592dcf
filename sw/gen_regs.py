#!/usr/bin/env python3
# =============================================================================
# gen_regs.py : writes the register header, package and tables
# =============================================================================
"""Generate cbr_regs.h, cbr_regs_pkg.sv and registers.rst from sw/regs.yaml.

Run from anywhere: python3 sw/gen_regs.py [--check]
With --check nothing is written and the exit code is 1 when a committed
output differs from what the map gives.
"""

import argparse
import pathlib
import sys

import yaml

ROOT = pathlib.Path(__file__).resolve().parent.parent
SOURCE = ROOT / "sw" / "regs.yaml"
HEADER = ROOT / "sw" / "include" / "cbr_regs.h"
PACKAGE = ROOT / "dv" / "tb" / "cbr_regs_pkg.sv"
DOC = ROOT / "doc" / "registers.rst"

RULE = "=" * 77
ACCESS = ("ro", "rw", "w1c", "wc", "w1s", "key", "start")
ACCESS_TEXT = {
    "ro": "RO",
    "rw": "RW",
    "w1c": "W1C",
    "wc": "WC",
    "w1s": "W1S",
    "key": "KEY",
    "start": "START",
}


# -----------------------------------------------------------------------------
# Map loading and checks
# -----------------------------------------------------------------------------
FIELD_KEYS = {"name", "lsb", "width", "access", "reset", "text", "values", "min"}


class Field:
    def __init__(self, raw, access_override=None):
        self.name = raw["name"]
        # an unquoted comma in a flow mapping splits the text into a stray key
        unknown = set(raw) - FIELD_KEYS
        if unknown:
            raise ValueError(f"field {self.name}: unknown keys {sorted(unknown)}")
        self.lsb = int(raw["lsb"])
        self.width = int(raw["width"])
        self.access = access_override or raw["access"]
        if self.access not in ACCESS:
            raise ValueError(f"field {self.name}: unknown access {self.access}")
        reset = raw["reset"]
        if access_override == "ro" and raw["access"] == "w1c":
            reset = 0
        self.live = reset == "live"
        self.reset = 0 if self.live else int(reset)
        self.text = raw["text"]
        self.values = raw.get("values", {})
        self.min = int(raw["min"]) if "min" in raw else None
        if self.lsb + self.width > 32:
            raise ValueError(f"field {self.name} passes bit 31")
        if self.reset >> self.width:
            raise ValueError(f"field {self.name}: reset too wide")
        if self.min is not None and (self.access != "rw" or self.min >> self.width):
            raise ValueError(f"field {self.name}: minimum needs a wide enough rw field")
        if self.min is not None and not self.live and self.reset < self.min:
            raise ValueError(f"field {self.name}: reset below the minimum")

    @property
    def mask(self):
        return ((1 << self.width) - 1) << self.lsb

    def bits(self):
        if self.width == 1:
            return f"{self.lsb}"
        return f"{self.lsb + self.width - 1}:{self.lsb}"


class Register:
    def __init__(self, raw, block, fields):
        self.name = raw["name"]
        self.block = block
        self.offset = int(raw["offset"])
        self.count = int(raw.get("count", 1))
        self.step = int(raw.get("step", 4))
        self.text = " ".join(str(raw["text"]).split())
        self.test_mode = bool(raw.get("test_mode", block.test_mode))
        self.test_write = bool(raw.get("test_write", False))
        if self.test_mode and self.test_write:
            raise ValueError(f"{self.name}: test_mode already covers writes")
        self.fields = fields
        used = 0
        for field in fields:
            if used & field.mask:
                raise ValueError(f"{self.name}.{field.name} overlaps")
            used |= field.mask

    @property
    def base_offset(self):
        # banked registers give their offset inside the bank window
        return self.block.base + self.offset if self.block.instances > 1 else self.offset

    def addresses(self):
        """Every (address, label) of the register, banks and array words expanded."""
        result = []
        for bank in range(self.block.instances):
            for index in range(self.count):
                address = self.base_offset + bank * self.block.stride + index * self.step
                label = self.name
                if self.block.instances > 1:
                    label += f"[{bank}]"
                if self.count > 1:
                    label += f"{index}"
                result.append((address, label))
        return result

    def mask(self, *codes):
        value = 0
        for field in self.fields:
            if field.access in codes:
                value |= field.mask
        return value

    @property
    def reset(self):
        return sum(field.reset << field.lsb for field in self.fields)

    @property
    def reset_mask(self):
        return sum(field.mask for field in self.fields if not field.live)

    @property
    def read_only(self):
        return all(field.access == "ro" for field in self.fields)

    def access_text(self):
        codes = sorted({field.access for field in self.fields}, key=ACCESS.index)
        return "/".join(ACCESS_TEXT[code] for code in codes)


class Block:
    def __init__(self, raw):
        self.name = raw["name"]
        self.title = raw["title"]
        self.text = " ".join(raw["text"].split())
        self.base = int(raw["base"])
        self.instances = int(raw.get("instances", 1))
        self.stride = int(raw.get("stride", 0))
        self.test_mode = bool(raw.get("test_mode", False))
        self.registers = []


def load(path):
    raw = yaml.safe_load(path.read_text())
    blocks = []
    by_name = {}
    for raw_block in raw["blocks"]:
        block = Block(raw_block)
        for raw_reg in raw_block["registers"]:
            if "same_fields" in raw_reg:
                source = by_name[raw_reg["same_fields"]]
                fields = [Field(f, raw_reg["access"]) for f in source]
            else:
                fields = [Field(f) for f in raw_reg["fields"]]
            by_name[raw_reg["name"]] = raw_reg.get("fields") or by_name[raw_reg["same_fields"]]
            block.registers.append(Register(raw_reg, block, fields))
        blocks.append(block)

    seen = {}
    limit = 1 << int(raw["addr_width"])
    for block in blocks:
        for reg in block.registers:
            for address, label in reg.addresses():
                if address % 4 or address >= limit:
                    raise ValueError(f"{label}: bad address {address:#x}")
                if address in seen:
                    raise ValueError(f"{label} and {seen[address]} share {address:#x}")
                seen[address] = label
    return raw, blocks


# -----------------------------------------------------------------------------
# C header
# -----------------------------------------------------------------------------
def hex32(value):
    return f"0x{value:08X}u"


def c_header(raw, blocks):
    lines = [
        f"// {RULE}",
        "// cbr_regs.h : register map generated by sw/gen_regs.py",
        f"// {RULE}",
        "",
        "#ifndef CBR_REGS_H",
        "#define CBR_REGS_H",
        "",
        f"#define CBR_TEST_KEY {hex32(int(raw['test_key']))}",
    ]
    for block in blocks:
        lines += ["", f"// {'-' * 77}", f"// {block.title}", f"// {'-' * 77}"]
        if block.instances > 1:
            lines.append(f"#define CBR_{block.name}_BANKS {block.instances}u")
            lines.append(f"#define CBR_{block.name}_STRIDE 0x{block.stride:03X}u")
        for reg in block.registers:
            lines.append("")
            name = f"CBR_{reg.name}"
            banked = block.instances > 1
            if banked and reg.count > 1:
                lines.append(
                    f"#define {name}_OFFSET(bank, n) "
                    f"(0x{reg.base_offset:03X}u + 0x{block.stride:03X}u * (bank) + {reg.step}u * (n))"
                )
            elif banked:
                lines.append(
                    f"#define {name}_OFFSET(bank) (0x{reg.base_offset:03X}u + 0x{block.stride:03X}u * (bank))"
                )
            elif reg.count > 1:
                lines.append(f"#define {name}_OFFSET(n) (0x{reg.base_offset:03X}u + {reg.step}u * (n))")
            else:
                lines.append(f"#define {name}_OFFSET 0x{reg.base_offset:03X}u")
            if reg.count > 1:
                lines.append(f"#define {name}_COUNT {reg.count}u")
            lines.append(f"#define {name}_RESET {hex32(reg.reset)}")
            for field in reg.fields:
                prefix = f"{name}_{field.name}"
                lines.append(f"#define {prefix}_SHIFT {field.lsb}u")
                lines.append(f"#define {prefix}_WIDTH {field.width}u")
                lines.append(f"#define {prefix}_MASK {hex32(field.mask)}")
                if field.min is not None:
                    lines.append(f"#define {prefix}_MIN {field.min}u")
                for value_name, value in field.values.items():
                    lines.append(f"#define {prefix}_{value_name} {value}u")
    lines += ["", "#endif", ""]
    return "\n".join(lines)


# -----------------------------------------------------------------------------
# Testbench package
# -----------------------------------------------------------------------------
def sv_hex(width, value):
    return f"{width}'h{value:0{(width + 3) // 4}X}"


def sv_package(raw, blocks):
    addr_width = int(raw["addr_width"])
    lines = [
        f"// {RULE}",
        "// cbr_regs_pkg.sv : register map generated by sw/gen_regs.py",
        f"// {RULE}",
        "",
        "package cbr_regs_pkg;",
        "",
        f"  localparam int unsigned REG_ADDR_W = {addr_width};",
        f"  localparam logic [31:0] TEST_KEY = {sv_hex(32, int(raw['test_key']))};",
    ]
    for block in blocks:
        lines += ["", f"  // {'-' * 75}", f"  // {block.title}", f"  // {'-' * 75}"]
        if block.instances > 1:
            lines.append(f"  localparam int unsigned {block.name}_BANKS = {block.instances};")
            lines.append(
                f"  localparam logic [REG_ADDR_W-1:0] {block.name}_STRIDE = {sv_hex(addr_width, block.stride)};"
            )
        for reg in block.registers:
            lines.append("")
            lines.append(
                f"  localparam logic [REG_ADDR_W-1:0] {reg.name}_OFFSET = {sv_hex(addr_width, reg.base_offset)};"
            )
            if reg.count > 1:
                lines.append(f"  localparam int unsigned {reg.name}_COUNT = {reg.count};")
                lines.append(f"  localparam int unsigned {reg.name}_STEP = {reg.step};")
            lines.append(f"  localparam logic [31:0] {reg.name}_RESET = {sv_hex(32, reg.reset)};")
            for field in reg.fields:
                prefix = f"{reg.name}_{field.name}"
                lines.append(f"  localparam int unsigned {prefix}_LSB = {field.lsb};")
                lines.append(f"  localparam int unsigned {prefix}_WIDTH = {field.width};")
                lines.append(f"  localparam logic [31:0] {prefix}_MASK = {sv_hex(32, field.mask)};")
                if field.min is not None:
                    lines.append(f"  localparam int unsigned {prefix}_MIN = {field.min};")
                for value_name, value in field.values.items():
                    lines.append(f"  localparam int unsigned {prefix}_{value_name} = {value};")

    rows = []
    for block in blocks:
        for reg in block.registers:
            for address, label in reg.addresses():
                rows.append((address, label, reg))
    rows.sort(key=lambda row: row[0])

    def table(type_text, name, values):
        body = ",\n".join(f"      {value}" for value in values)
        return [f"  localparam {type_text} {name}[REG_COUNT] = '{{", body, "  };", ""]

    lines += [
        "",
        f"  // {'-' * 75}",
        "  // Every register, banks and words expanded",
        f"  // {'-' * 75}",
        f"  localparam int unsigned REG_COUNT = {len(rows)};",
        "",
    ]
    lines += table("string", "REG_NAME", [f'"{label}"' for _, label, _ in rows])
    lines += table("logic [REG_ADDR_W-1:0]", "REG_ADDR", [sv_hex(addr_width, a) for a, _, _ in rows])
    lines += table("logic [31:0]", "REG_RESET", [sv_hex(32, r.reset) for _, _, r in rows])
    lines += table("logic [31:0]", "REG_RESET_MASK", [sv_hex(32, r.reset_mask) for _, _, r in rows])
    lines += table("logic [31:0]", "REG_RW_MASK", [sv_hex(32, r.mask("rw")) for _, _, r in rows])
    lines += table("logic [31:0]", "REG_W1C_MASK", [sv_hex(32, r.mask("w1c")) for _, _, r in rows])
    lines += table("logic [31:0]", "REG_START_MASK", [sv_hex(32, r.mask("start")) for _, _, r in rows])
    lines += table("bit", "REG_READ_ONLY", [f"1'b{int(r.read_only)}" for _, _, r in rows])
    lines += table("bit", "REG_TEST_MODE", [f"1'b{int(r.test_mode)}" for _, _, r in rows])
    lines += table("bit", "REG_TEST_WRITE", [f"1'b{int(r.test_write)}" for _, _, r in rows])
    lines += ["endpackage", ""]
    return "\n".join(lines)


# -----------------------------------------------------------------------------
# Register tables for the documentation
# -----------------------------------------------------------------------------
def rst_table(header, rows):
    widths = [max(len(str(cell)) for cell in column) for column in zip(header, *rows)]
    rule = "  ".join("=" * width for width in widths)

    def line(cells):
        return "  ".join(str(cell).ljust(width) for cell, width in zip(cells, widths)).rstrip()

    return [rule, line(header), rule] + [line(row) for row in rows] + [rule]


def title(text, mark):
    return [text, mark * len(text)]


def offset_text(reg):
    block = reg.block
    text = f"0x{reg.base_offset:03X}"
    if block.instances > 1:
        text += f" + 0x{block.stride:02X} x bank"
    if reg.count > 1:
        text += f" + {reg.step} x n"
    return text


def field_text(field):
    text = field.text
    if field.values:
        text += " (" + ", ".join(f"{value} {name}" for name, value in field.values.items()) + ")"
    if field.min is not None:
        text += f", at least {field.min}"
    return text


def test_mode_text(reg):
    if reg.test_mode:
        return "yes"
    return "write" if reg.test_write else "no"


def rst_doc(raw, blocks):
    lines = [
        f".. {RULE}",
        ".. registers.rst : register map generated by sw/gen_regs.py",
        f".. {RULE}",
        "",
    ]
    lines += ["=" * 9, "Registers", "=" * 9, ""]
    lines += [" ".join(raw["intro"].split()), ""]
    lines += title("1 Access errors", "=") + [""]
    lines += ["PSLVERR is returned in the access phase in the following cases, and the access then has no effect.", ""]
    lines += rst_table(("Case",), [(row,) for row in raw["rules"]]) + [""]
    lines += [
        f"Test mode is entered by writing the key 0x{int(raw['test_key']):08X} to TEST_CTRL.",
        "",
    ]
    lines += ["The following table gives the access codes used in the field tables.", ""]
    lines += rst_table(
        ("Code", "Meaning"),
        [
            ("RO", "Read only"),
            ("RW", "Read and write"),
            ("W1C", "Write 1 to clear"),
            ("WC", "Any write to the register clears the field"),
            ("W1S", "Write 1 to set, cleared by system reset"),
            ("KEY", "Test key entry, reads the test mode"),
            ("START", "Write 1 to start a command, reads 0"),
        ],
    )
    lines += [""]

    lines += title("2 Register summary", "=") + [""]
    lines += ["The following table lists the registers by offset.", ""]
    summary = []
    for block in blocks:
        for reg in block.registers:
            name = reg.name + (f"0..{reg.count - 1}" if reg.count > 1 else "")
            summary.append(
                (offset_text(reg), name, reg.access_text(), test_mode_text(reg), reg.text.split(".")[0])
            )
    lines += rst_table(("Offset", "Name", "Access", "Test mode", "Description"), summary) + [""]
    lines += [
        "A register marked write in the test mode column can be read at any time, and its writes are "
        "refused while test mode is off. A field with a minimum refuses a write that would leave it "
        "below that value.",
        "",
    ]

    for number, block in enumerate(blocks, start=3):
        lines += title(f"{number} {block.title}", "=") + [""]
        lines += [block.text, ""]
        for index, reg in enumerate(block.registers, start=1):
            lines += title(f"{number}.{index} {reg.name} ({offset_text(reg)})", "-") + [""]
            lines += [reg.text, ""]
            lines += [f"The following table gives the fields of {reg.name}.", ""]
            rows = []
            for field in sorted(reg.fields, key=lambda f: -f.lsb):
                reset = "input" if field.live else f"0x{field.reset:X}"
                rows.append((field.bits(), field.name, ACCESS_TEXT[field.access], reset, field_text(field)))
            lines += rst_table(("Bits", "Field", "Access", "Reset", "Description"), rows) + [""]
    return "\n".join(lines).rstrip() + "\n"


# -----------------------------------------------------------------------------
# Main
# -----------------------------------------------------------------------------
def main():
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("--check", action="store_true", help="compare instead of writing")
    args = parser.parse_args()

    raw, blocks = load(SOURCE)
    outputs = {
        HEADER: c_header(raw, blocks),
        PACKAGE: sv_package(raw, blocks),
        DOC: rst_doc(raw, blocks),
    }

    stale = []
    for path, text in outputs.items():
        if args.check:
            if not path.exists() or path.read_text() != text:
                stale.append(path)
        else:
            path.parent.mkdir(parents=True, exist_ok=True)
            path.write_text(text)
    for path in stale:
        print(f"out of date: {path.relative_to(ROOT)}", file=sys.stderr)
    return 1 if stale else 0


if __name__ == "__main__":
    sys.exit(main())
