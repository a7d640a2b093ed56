# ============================================================================
# test_stl_regs.py : register header and reset values against the spec
# ============================================================================

import re
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiLiteBus, AxiLiteMaster

REPO = Path(__file__).resolve().parents[3]
SPEC = REPO / "doc" / "interface.rst"
HEADER = REPO / "sw" / "stl_regs.h"


# ----------------------------------------------------------------------------
# Specification tables
# ----------------------------------------------------------------------------

def table_after(lines, heading):
    """Rows of the first simple table after a section heading."""
    start = next(i for i, line in enumerate(lines) if line.strip() == heading)
    borders = []
    for i in range(start + 1, len(lines)):
        if re.fullmatch(r"=+( +=+)*", lines[i].strip()):
            borders.append(i)
            if len(borders) == 3:
                break
    top, under_header, bottom = borders
    columns = [m.span() for m in re.finditer(r"=+", lines[top])]

    def cells(line):
        out = []
        for n, (lo, _) in enumerate(columns):
            hi = columns[n + 1][0] if n + 1 < len(columns) else len(line)
            out.append(line[lo:hi].strip())
        return out

    rows = []
    for line in lines[under_header + 1:bottom]:
        if not line.strip():
            continue
        parts = cells(line)
        if rows and not any(parts[:-1]):
            rows[-1][-1] += " " + parts[-1]
        else:
            rows.append(parts)
    return rows


def bits_of(text):
    msb, _, lsb = text.partition(":")
    return int(msb), int(lsb or msb)


def spec_maps():
    lines = SPEC.read_text().splitlines()
    text = SPEC.read_text()

    registers = {}
    for offset, name, kind, reset, _ in table_after(lines, "4.1 Register map"):
        name = re.sub(r"\[.*\]", "", name)
        registers[name] = (int(offset, 16), kind, reset)

    fields = {}
    for register, bits, description in table_after(lines, "4.2 Register fields"):
        label = re.match(r"[A-Z][A-Z0-9_]+\b", description)
        fields.setdefault(register, []).append((bits_of(bits), label.group(0) if label else None))
    select = re.search(r"CNT_SELECT bits (\d+:\d+) choose a group\s+and bits (\d+:\d+) an index", text)
    fields["CNT_SELECT"] = [(bits_of(select.group(1)), "GROUP"), (bits_of(select.group(2)), "INDEX")]

    opcode_bits = re.search(r"Bits (\d+:\d+) hold the opcode", text).group(1)
    opcodes = {}
    commands = {}
    command = None
    for name, opcode, bits, _ in table_after(lines, "5.2 Encoding"):
        if name:
            command = name
            opcodes[command] = int(opcode)
            commands[command] = []
        if bits != "-":
            commands[command].append(bits_of(bits))

    errors = {name: int(code) for code, name, _ in table_after(lines, "5.3 Errors")}
    counters = {name: int(index) for index, name, _ in table_after(lines, "10.1 Global counters")}
    groups = {name: int(group) for group, name, _, _ in table_after(lines, "10.2 Snapshot counters")}

    # Decision status and event type values, listed as "0 HIT, 1 P2C, ..."
    def values(heading, field):
        description = next(row[2] for row in table_after(lines, heading) if row[1] == field)
        return {name: int(value) for value, name in re.findall(r"(\d+) ([A-Z][A-Z0-9_]+)", description)}

    # Telemetry record fields, and the kinds listed as "0 depth, 1 ECN, ..."
    telemetry = {}
    kinds = {}
    for bits, field, description in table_after(lines, "3.3 Telemetry record"):
        if field in ("reserved", "unused"):
            continue
        telemetry[field.upper()] = bits_of(bits)
        if field == "kind":
            kinds = {name.upper(): int(value) for value, name in re.findall(r"(\d+) ([A-Za-z]+),", description)}

    codes = dict(errors=errors, counters=counters, groups=groups,
                 statuses=values("3.2 Decision", "status"), events=values("3.4 Event", "type"),
                 telemetry=telemetry, kinds=kinds)
    return registers, fields, bits_of(opcode_bits), opcodes, commands, codes


# ----------------------------------------------------------------------------
# Header
# ----------------------------------------------------------------------------

def header_macros():
    text = re.sub(r"/\*.*?\*/", "", HEADER.read_text(), flags=re.S)
    plain, functions = {}, {}
    for match in re.finditer(r"^#define\s+(\w+)(\(\w+\))?[ \t]+(.+)$", text, flags=re.M):
        name, argument, body = match.group(1), match.group(2), match.group(3).strip()
        if argument:
            functions[name] = (argument.strip("()"), body)
        else:
            plain[name] = int(re.sub(r"(?<=[0-9A-Fa-f])[uUlL]+\b", "", body), 0)
    return plain, functions


def expand(functions, plain, name, value):
    argument, body = functions[name]
    body = re.sub(r"\(unsigned\)", "", body)
    body = re.sub(r"(?<=\d)[uU]\b", "", body)
    body = re.sub(rf"\b{argument}\b", str(value), body)
    body = re.sub(r"\bSTL_\w+\b", lambda m: str(plain[m.group(0)]), body)
    return eval(body, {"__builtins__": {}})


def header_fields(plain, prefix):
    """Fields named PREFIX_<field>_SHIFT/_MASK, as {field: (msb, lsb)}."""
    found = {}
    for name, shift in plain.items():
        if name.startswith(prefix + "_") and name.endswith("_SHIFT"):
            field = name[len(prefix) + 1:-len("_SHIFT")]
            mask = plain[f"{prefix}_{field}_MASK"]
            assert mask, f"{prefix}_{field}_MASK is zero"
            low = (mask & -mask).bit_length() - 1
            high = mask.bit_length() - 1
            assert mask == ((1 << (high + 1)) - (1 << low)), f"{prefix}_{field}_MASK is not contiguous"
            assert low == shift, f"{prefix}_{field}: shift {shift}, mask starts at bit {low}"
            found[field] = (high, low)
    return found


# ----------------------------------------------------------------------------
# Static comparison
# ----------------------------------------------------------------------------

def compare_header():
    registers, fields, opcode_bits, opcodes, commands, codes = spec_maps()
    plain, functions = header_macros()
    problems = []

    def expect(name, value):
        if name not in plain:
            problems.append(f"{name} missing from the header")
        elif plain[name] != value:
            problems.append(f"{name} = {plain[name]:#x}, the spec gives {value:#x}")

    # Offsets, every one both ways
    for name, (offset, kind, reset) in registers.items():
        if name == "GCNT":
            expect("STL_REG_GCNT_BASE", offset)
            for index in range(16):
                got = expand(functions, plain, "STL_REG_GCNT", index)
                if got != offset + 4 * index:
                    problems.append(f"STL_REG_GCNT({index}) = {got:#x}, expected {offset + 4 * index:#x}")
        else:
            expect(f"STL_REG_{name}", offset)
    for name in plain:
        if name.startswith("STL_REG_") and name != "STL_REG_GCNT_BASE" and name[8:] not in registers:
            problems.append(f"{name} is not in the register map")

    # Reset values that the header states
    expect("STL_ID_VALUE", int(registers["ID"][2], 16))
    for name in plain:
        if name.startswith("STL_RST_"):
            register = name[8:]
            if register not in registers:
                problems.append(f"{name} names no register")
            else:
                expect(name, int(registers[register][2], 0))

    # Register fields, matched by name where the spec names them, else by bits
    for register, rows in fields.items():
        ours = header_fields(plain, f"STL_{register}")
        if register == "ERR_INFO":
            ours = header_fields(plain, "STL_ERR_INFO")
        spare = dict(ours)
        for bits, label in rows:
            if label and label in spare:
                if spare[label] != bits:
                    problems.append(f"STL_{register}_{label}: bits {spare[label]}, the spec gives {bits}")
                del spare[label]
                continue
            match = [field for field, got in spare.items() if got == bits]
            if not match:
                problems.append(f"{register} bits {bits[0]}:{bits[1]} ({label}) missing from the header")
            else:
                del spare[match[0]]
        for field, bits in spare.items():
            problems.append(f"STL_{register}_{field} ({bits[0]}:{bits[1]}) is not a field of the spec")

    # Commands
    op_high, op_low = opcode_bits
    expect("STL_CMD_OPCODE_SHIFT", op_low)
    expect("STL_CMD_OPCODE_MASK", (1 << (op_high + 1)) - (1 << op_low))
    for command, opcode in opcodes.items():
        expect(f"STL_OP_{command}", opcode)
        ours = sorted(header_fields(plain, f"STL_{command}").values())
        if ours != sorted(commands[command]):
            problems.append(f"{command} fields {ours}, the spec gives {sorted(commands[command])}")
    for name in plain:
        if name.startswith("STL_OP_") and name[7:] not in opcodes:
            problems.append(f"{name} is not a command of the spec")

    # Codes and indices
    for table, prefix in ((codes["errors"], "STL_ERR_"), (codes["counters"], "STL_GCNT_"),
                          (codes["groups"], "STL_CNT_"), (codes["statuses"], "STL_STS_"),
                          (codes["events"], "STL_EVT_")):
        for name, value in table.items():
            expect(prefix + name, value)

    # Telemetry record fields and kinds, both ways
    ours = header_fields(plain, "STL_TEL")
    for field, bits in codes["telemetry"].items():
        if ours.get(field) != bits:
            problems.append(f"STL_TEL_{field}: bits {ours.get(field)}, the spec gives {bits}")
    for field in ours:
        if field not in codes["telemetry"]:
            problems.append(f"STL_TEL_{field} is not a field of the telemetry record")
    for name, value in codes["kinds"].items():
        expect(f"STL_TEL_KIND_{name}", value)
    for name in plain:
        if (name.startswith("STL_TEL_KIND_") and not name.endswith(("_SHIFT", "_MASK")) and
                name[len("STL_TEL_KIND_"):] not in codes["kinds"]):
            problems.append(f"{name} is not a record kind of the spec")

    # Status and event values of the header that the spec does not list
    for table, prefix in ((codes["statuses"], "STL_STS_"), (codes["events"], "STL_EVT_")):
        for name in plain:
            if name.startswith(prefix) and name[len(prefix):] not in table:
                problems.append(f"{name} is not a value of the spec")
    return problems, registers, fields, codes


@cocotb.test()
async def test_header_against_spec(dut):
    """Every offset, field, opcode, command field and code of the header."""
    problems, registers, fields, codes = compare_header()
    dut._log.info("spec: %d registers, %d field rows", len(registers),
                  sum(len(rows) for rows in fields.values()))
    assert len(registers) >= 27, "register map table not found in full"
    assert len(codes["statuses"]) >= 6 and len(codes["events"]) >= 5, "status or event values not found"
    assert len(codes["telemetry"]) >= 5 and len(codes["kinds"]) >= 2, "telemetry record table not found in full"
    assert not problems, "\n".join(problems)


# ----------------------------------------------------------------------------
# Reset values over AXI4-Lite
# ----------------------------------------------------------------------------

@cocotb.test()
async def test_reset_values(dut):
    """Every readable register reads the spec's reset value after reset."""
    registers, fields = spec_maps()[:2]
    cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
    for name in ("init_done", "ecc_inject_done", "cnt_rd_done", "cnt_rd_data", "snap_done",
                 "tick", "ftick", "scan_passes", "gcnt_flat", "s_axil_awprot", "s_axil_arprot",
                 "s_axil_wstrb", "ramp_time", "win_rd_done", "win_count", "win_limit0", "win_limit1",
                 "win_stage", "win_ramping", "win_armed", "win_ramp", "win_full0", "win_full1",
                 "tel_kind_count", "sync_status", "sync_seq", "sync_peer", "scnt_flat"):
        getattr(dut, name).value = 0
    axil = AxiLiteMaster(AxiLiteBus.from_prefix(dut, "s_axil"), dut.clk, dut.rst)

    # The counter unit answers a window read a few clocks later, from a
    # frozen bank that is zero after reset
    async def counter_unit():
        while True:
            await RisingEdge(dut.clk)
            dut.cnt_rd_done.value = 0
            if int(dut.cnt_rd_valid.value):
                for _ in range(3):
                    await RisingEdge(dut.clk)
                dut.cnt_rd_done.value = 1

    # The connection unit answers a window read a few clocks later. After
    # reset every count and limit is zero and every slot is at stage 4.
    async def connection_unit():
        while True:
            await RisingEdge(dut.clk)
            dut.win_rd_done.value = 0
            dut.win_stage.value = 0
            if int(dut.win_rd_valid.value):
                for _ in range(2):
                    await RisingEdge(dut.clk)
                dut.win_rd_done.value = 1
                dut.win_stage.value = 4

    cocotb.start_soon(counter_unit())
    cocotb.start_soon(connection_unit())
    dut.rst.value = 1
    for _ in range(3):
        await RisingEdge(dut.clk)
    dut.rst.value = 0

    async def read(address):
        return int.from_bytes((await axil.read(address, 4)).data, "little")

    build_fields = {label: bits for bits, label in fields["BUILD"]}
    parameters = {"HAS_TREE": 1, "HAS_WEIGHT": 1, "HAS_ECC": 1, "HAS_FTAB": 1}
    for name in ("HAS_TREE", "HAS_WEIGHT", "HAS_ECC", "HAS_FTAB", "SLOT_W", "BKT_W", "POOL_W"):
        parameters[name] = int(getattr(dut, name).value)
    build = sum(parameters[name] << build_fields[name][1] for name in parameters)

    checked = 0
    for name, (offset, kind, reset) in registers.items():
        if kind == "WO" or reset == "-":
            continue
        expected = build if reset == "build" else int(reset, 0)
        count = 16 if name == "GCNT" else 1
        for index in range(count):
            got = await read(offset + 4 * index)
            assert got == expected, f"{name} at {offset + 4 * index:#05x} reads {got:#x}, reset is {expected:#x}"
            checked += 1
    for offset in (0x02C, 0x030, 0x0E4, 0xFFC):
        assert await read(offset) == 0, f"unlisted address {offset:#05x} must read zero"
    dut._log.info("%d register reads match the spec", checked)
