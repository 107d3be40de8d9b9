"""The C register header against the register tables of the interface specification and the design."""

import os
import re
import shutil
import subprocess
from pathlib import Path

import cocotb

import regs
from engine import NUM_DOMAINS, NUM_PORTS, NS_PER_SECOND
from test_clock import check_snapshot, snapshot, step, step_to_boundary
from topenv import TestFailure, run
from traffic import ONE_STEP_SHAPES, one_step

ROOT = Path(__file__).resolve().parents[3]
HEADER = ROOT / "include" / "gi_regs.h"
SPEC = ROOT / "doc" / "interface.rst"
FULL = 0xFFFF_FFFF

# Header field macros and the register field of the specification each one names, by the start of its description
FIELDS = (
    ("GI_PARAMS_PORTS", "PARAMS", "ports"),
    ("GI_PARAMS_DOMAINS", "PARAMS", "domains"),
    ("GI_PARAMS_RL", "PARAMS", "rl"),
    ("GI_SEC_HI", "PHC_TIME_SEC_HI", "seconds"),
    ("GI_EPOCH", "PHC_TIME_SEC_HI", "epoch"),
    ("GI_NS", "PHC_TIME_NS", "nanoseconds"),
    ("GI_PHC_CMD_STEP", "PHC_CMD", "step"),
    ("GI_TRK_AGE_LIMIT", "TRK_AGE_LIMIT", "tracker age limit"),
    ("GI_TRK_LIVE", "TRK_LIVE", "live tracker entries"),
    ("GI_DOMAIN_NUMBER", "DOMAIN_CFG(0)", "domainNumber"),
    ("GI_DOMAIN_UPSTREAM", "DOMAIN_CFG(0)", "upstream_port"),
    ("GI_DOMAIN_RR_MEASURED", "DOMAIN_CFG(0)", "rr_measured"),
    ("GI_DOMAIN_WINDOW", "DOMAIN_CFG(0)", "rr_window"),
    ("GI_DOMAIN_VALID", "DOMAIN_CFG(0)", "valid"),
    ("GI_RR_HI", "DOMAIN_RR_HI(0)", "rr"),
    ("GI_RR_MEAS_VALID", "RR_MEAS_HI(0)", "valid"),
    ("GI_SERVO_CFG_ENABLE", "SERVO_CFG", "enable"),
    ("GI_SERVO_CFG_DOMAIN", "SERVO_CFG", "slave domain index"),
    ("GI_SERVO_CFG_PATH_DELAY_REG", "SERVO_CFG", "path_delay_register"),
    ("GI_SERVO_OUTLIER_RUN", "SERVO_OUTLIER_RUN", "most outliers"),
    ("GI_PORT_MODE_P2P", "PORT_MODE(0)", "p2p"),
    ("GI_PORT_MODE_TWO_STEP", "PORT_MODE(0)", "two_step_responder"),
    ("GI_PORT_MODE_LD_MEASURED", "PORT_MODE(0)", "ld_measured"),
    ("GI_PDLY_CFG_ENABLE", "PDLY_CFG(0)", "enable"),
    ("GI_PDLY_CFG_UDP", "PDLY_CFG(0)", "udp"),
    ("GI_PDLY_CFG_AVG_SHIFT", "PDLY_CFG(0)", "avg_shift"),
    ("GI_PDLY_CFG_WINDOW", "PDLY_CFG(0)", "window"),
    ("GI_MAC_ADDR_HI", "MAC_ADDR_HI(0)", "source MAC address"),
    ("GI_NRR_HI_LINK_DELAY_VALID", "NRR_HI(0)", "meanLinkDelay valid"),
    ("GI_NRR_HI_VALID", "NRR_HI(0)", "ratio measured"),
)

# Index ranges of the function-like macros, by their parameter names
INDEX_BOUNDS = {
    ("n",): ("2u",),
    ("d",): ("GI_NUM_DOMAINS",),
    ("p",): ("GI_NUM_PORTS",),
    ("p", "i"): ("GI_NUM_PORTS", "GI_NUM_COUNTERS"),
    ("i",): ("GI_NUM_GLOBAL_COUNTERS",),
}


# Specification tables


def list_tables(text):
    """Every list-table of an RST text as rows of cell strings, header row first."""
    tables = []
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if lines[index].strip() != ".. list-table::":
            index += 1
            continue
        index += 1
        rows = []
        while index < len(lines):
            line = lines[index]
            if line.startswith("   * - "):
                rows.append([line[7:].strip()])
            elif line.startswith("     - "):
                rows[-1].append(line[7:].strip())
            elif line.startswith("       ") and rows:
                rows[-1][-1] = (rows[-1][-1] + " " + line.strip()).strip()
            elif line.strip() and not line.startswith("   "):
                break
            index += 1
        tables.append(rows)
    return tables


def table_with(tables, header):
    matches = [rows for rows in tables if rows and rows[0] == list(header)]
    if len(matches) != 1:
        raise TestFailure(f"the specification has {len(matches)} tables headed {header}")
    return matches[0][1:]


def bare(text):
    return text.replace("``", "").strip()


def bit_range(text):
    """(high, low) of a leading "[h:l]", "[b]" or "bit b", or None."""
    match = re.match(r"\s*(?:\[(\d+)(?::(\d+))?\]|bit (\d+))", text)
    if not match:
        return None
    if match.group(3) is not None:
        bit = int(match.group(3))
        return bit, bit
    high = int(match.group(1))
    return high, int(match.group(2)) if match.group(2) is not None else high


def field_list(text):
    """(high, low, description) of every positioned field in a Fields cell."""
    fields = []
    for piece in re.split(r"[,;]", bare(text)):
        position = bit_range(piece)
        if position is not None:
            description = re.sub(r"^\s*(?:\[[\d:]+\]|bit \d+)\s*", "", piece).strip()
            fields.append((*position, description))
    return fields


def bits_of(high, low):
    return ((1 << (high + 1)) - 1) & ~((1 << low) - 1)


class Spec:
    """Registers, counters and interrupt bits as the specification lists them."""

    def __init__(self, text):
        tables = list_tables(text)
        self.counters = [bare(row[1]) for row in table_with(tables, ("i", "Counter", "Advances for"))]
        self.global_counters = [bare(row[1]) for row in table_with(tables, ("i", "Global counter", "Advances for"))]
        self.interrupts = {}
        for bits_cell, names_cell, _ in table_with(tables, ("Bit", "Name", "Set by")):
            names = [bare(name) for name in names_cell.split(",")]
            if "+" in bits_cell:
                base = int(bits_cell.split("+")[0])
                for p in range(NUM_PORTS):
                    self.interrupts[names[0].replace("(p)", f"({p})")] = base + p
            else:
                for bit, name in zip(bits_cell.split(","), names):
                    self.interrupts[name] = int(bit)
        self.int_mask = sum(1 << bit for bit in self.interrupts.values())

        # Address -> (name, access, reset, writable mask, fields cell)
        self.registers = {}
        previous_names = []
        for address_cell, name_cell, access_cell, reset_cell, fields_cell in table_with(
            tables, ("Address", "Name", "Access", "Reset", "Fields")
        ):
            access = {"RO, write clears": "CNT"}.get(access_cell, access_cell)
            # A reset given as a signal name (STATUS) reads that signal
            reset = int(reset_cell, 0) if re.fullmatch(r"0x[0-9A-Fa-f]+|\d+", reset_cell) else bare(reset_cell)
            names = [bare(name) for name in re.split(r"``,\s*``", name_cell)]
            mask = self.mask_of(fields_cell)
            if " to " in address_cell:
                first, last = (int(value, 0) for value in address_cell.split(" to "))
                if len(names) == 1 and names[0].endswith("*"):
                    prefix = names[0][:-1]
                    names = [prefix + name.split("_", 1)[1] for name in previous_names]
                previous_names = names
                for offset, name in enumerate(names):
                    self.add(first + 4 * offset, name, access, reset, mask, fields_cell)
                if first + 4 * (len(names) - 1) != last:
                    raise TestFailure(f"register row {address_cell} names {len(names)} words")
                continue
            variables = sorted(set(re.findall(r"\b([a-z])\b", address_cell)))
            if not variables:
                self.add(int(address_cell, 0), names[0], access, reset, mask, fields_cell)
                continue
            for values in self.index_space(variables, names[0]):
                scope = dict(zip(variables, values))
                address = eval(address_cell, {"__builtins__": {}}, scope)
                name = names[0]
                for variable, value in scope.items():
                    name = re.sub(rf"\b{variable}\b", str(value), name)
                self.add(address, name, access, reset, mask, fields_cell)

    def index_space(self, variables, name):
        sizes = {"d": NUM_DOMAINS, "p": NUM_PORTS}
        if variables == ["i"] and name.startswith("GLOBAL"):
            sizes["i"] = len(self.global_counters)
        else:
            sizes["i"] = len(self.counters)
        spaces = [[]]
        for variable in variables:
            spaces = [values + [value] for values in spaces for value in range(sizes[variable])]
        return spaces

    def mask_of(self, fields_cell):
        text = bare(fields_cell)
        if "interrupt table" in text or text == "same bits":
            return None
        fields = field_list(text)
        if not fields:
            return FULL
        return sum(bits_of(high, low) for high, low, _ in fields)

    def add(self, address, name, access, reset, mask, fields_cell):
        if address in self.registers:
            raise TestFailure(f"the specification maps {address:#05x} twice")
        if mask is None:
            mask = self.int_mask
        self.registers[address] = (name, access, reset, mask, fields_cell)

    def by_name(self, name):
        return next(address for address, entry in self.registers.items() if entry[0] == name)


# Header


def header_macros(text):
    """(name, parameters or None, body) of every #define with a value."""
    macros = []
    for match in re.finditer(r"^#define\s+(GI_\w+)(\(([^)]*)\))?[ \t]+(\S.*?)\s*$", text, re.MULTILINE):
        parameters = tuple(part.strip() for part in match.group(3).split(",")) if match.group(2) else None
        macros.append((match.group(1), parameters, match.group(4)))
    return macros


def program(macros):
    """C source that prints every macro, function-like ones over their whole index range."""
    lines = ["#include <stdio.h>", '#include "gi_regs.h"', "", "int main(void)", "{"]
    for name, parameters, _ in macros:
        if parameters is None:
            lines.append(f'    printf("{name} %lu\\n", (unsigned long)({name}));')
            continue
        bounds = INDEX_BOUNDS.get(parameters)
        if bounds is None:
            raise TestFailure(f"{name}: no index range for parameters {parameters}")
        indent = "    "
        opened = 0
        for parameter, bound in zip(parameters, bounds):
            lines.append(f"{indent}for (unsigned {parameter} = 0; {parameter} < {bound}; {parameter}++) {{")
            indent += "    "
            opened += 1
        formats = ",".join("%u" for _ in parameters)
        arguments = ", ".join(parameters)
        lines.append(f'{indent}printf("{name}({formats}) %lu\\n", {arguments}, (unsigned long)({name}({arguments})));')
        for _ in range(opened):
            indent = indent[:-4]
            lines.append(f"{indent}}}")
    lines += ["    return 0;", "}", ""]
    return "\n".join(lines)


def build_folder():
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = (Path(results).parent if results else Path.cwd()) / "header"
    folder.mkdir(parents=True, exist_ok=True)
    return folder


def compile_header():
    """Compile and run the header program; returns {macro or macro(args): value}."""
    compiler = shutil.which(os.environ.get("CC", "cc"))
    if compiler is None:
        raise TestFailure("no C compiler found, so the header cannot be checked")
    folder = build_folder()
    source = folder / "print_regs.c"
    binary = folder / "print_regs"
    source.write_text(program(header_macros(HEADER.read_text())))
    command = [compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic", f"-I{HEADER.parent}", str(source)]
    built = subprocess.run(command + ["-o", str(binary)], capture_output=True, text=True)
    if built.returncode:
        raise TestFailure(f"the header program does not compile:\n{built.stderr}")
    ran = subprocess.run([str(binary)], capture_output=True, text=True, check=True)
    (folder / "print_regs.txt").write_text(ran.stdout)
    values = {}
    for line in ran.stdout.splitlines():
        key, value = line.rsplit(" ", 1)
        values[key] = int(value)
    return values


def header_registers(values):
    """Address -> register name in the specification's spelling, from the GI_REG_ macros."""
    registers = {}
    for key, address in values.items():
        if not key.startswith("GI_REG_"):
            continue
        name = key[len("GI_REG_") :].replace(",", ", ")
        capture = re.fullmatch(r"CAP_(\w+)\((\d)\)", name)
        if capture:
            name = f"CAP{capture.group(2)}_{capture.group(1)}"
        registers.setdefault(address, []).append(name)
    return registers


def header_field(values, stem):
    """(mask, shift or None) of a header field: STEM_MASK with STEM_SHIFT, or a one-bit STEM."""
    if f"{stem}_MASK" in values:
        return values[f"{stem}_MASK"], values.get(f"{stem}_SHIFT")
    if stem in values:
        return values[stem], None
    return None, None


def agreement(values, spec):
    """Every difference between the header and the specification's tables."""
    problems = []

    # Addresses and names
    header = header_registers(values)
    for address, (name, *_) in sorted(spec.registers.items()):
        names = header.get(address)
        if names is None:
            problems.append(f"{name} at {address:#05x} has no GI_REG_ macro")
        elif name not in names:
            problems.append(f"{address:#05x} is {name} in the specification and {names} in the header")
    for address, names in sorted(header.items()):
        if address not in spec.registers:
            problems.append(f"header {names} at {address:#05x} is not in the register table")

    # Counter indices and sizes
    for prefix, names, size in (
        ("GI_CNT_", spec.counters, "GI_NUM_COUNTERS"),
        ("GI_GCNT_", spec.global_counters, "GI_NUM_GLOBAL_COUNTERS"),
    ):
        if values.get(size) != len(names):
            problems.append(f"{size} is {values.get(size)}, the specification lists {len(names)} counters")
        for index, name in enumerate(names):
            macro = prefix + name.upper()
            if values.get(macro) != index:
                problems.append(f"{macro} is {values.get(macro)}, the specification gives index {index}")
        extra = {key for key in values if key.startswith(prefix)} - {prefix + name.upper() for name in names}
        problems += [f"{key} names no counter of the specification" for key in sorted(extra)]

    # Interrupt bits
    for name, bit in spec.interrupts.items():
        indexed = re.fullmatch(r"(\w+)\((\d)\)", name)
        capture = re.fullmatch(r"capture(\d)", name)
        if capture:
            macro = f"GI_INT_CAP({capture.group(1)})"
        elif indexed:
            macro = f"GI_INT_{indexed.group(1).upper()}({indexed.group(2)})"
        else:
            macro = f"GI_INT_{name.upper()}"
        if values.get(macro) != 1 << bit:
            problems.append(f"interrupt {name} (bit {bit}): {macro} is {values.get(macro)}, expected {1 << bit:#x}")
    if values.get("GI_INT_MASK") != spec.int_mask:
        problems.append(f"GI_INT_MASK is {values.get('GI_INT_MASK', 0):#x}, the interrupt table gives {spec.int_mask:#x}")

    # Sizes and reset values
    params = spec.registers[spec.by_name("PARAMS")][2]
    checks = (
        ("GI_NUM_PORTS", params & 0xFF),
        ("GI_NUM_DOMAINS", params >> 8 & 0xF),
        ("GI_ID_VALUE", spec.registers[spec.by_name("ID")][2]),
        ("GI_RR_ONE_HI", spec.registers[spec.by_name("DOMAIN_RR_HI(0)")][2]),
        ("GI_RR_ONE_HI", spec.registers[spec.by_name("NRR_HI(0)")][2]),
        ("GI_PHC_STEP_NS_MAX", NS_PER_SECOND - 1),
        ("GI_RR_FRAC_BITS", 40),
        ("GI_SERVO_GAIN_FRAC_BITS", 16),
        ("GI_TRK_AGE_TICK_CYCLES", 256),
    )
    for macro, expected in checks:
        if values.get(macro) != expected:
            problems.append(f"{macro} is {values.get(macro)}, the specification gives {expected}")

    # Fields
    for stem, register, description in FIELDS:
        fields = field_list(spec.registers[spec.by_name(register)][4])
        matches = [(high, low) for high, low, text in fields if text.startswith(description)]
        mask, shift = header_field(values, stem)
        if len(matches) != 1:
            problems.append(f"{register} has {len(matches)} fields described as '{description}'")
            continue
        high, low = matches[0]
        if mask != bits_of(high, low) or shift not in (None, low):
            problems.append(f"{stem}: mask {mask} shift {shift}, the specification gives [{high}:{low}] of {register}")
        if shift is None and high != low and low:
            problems.append(f"{stem}: a field of several bits above bit 0 without a _SHIFT macro")
    cap_cell = spec.registers[spec.by_name("CAP0_FRAC")][4]
    cap = re.search(r"fraction in \[(\d+):(\d+)\]", cap_cell)
    if cap is None or values.get("GI_CAP_FRAC_MASK") != bits_of(int(cap.group(1)), int(cap.group(2))):
        problems.append(f"GI_CAP_FRAC_MASK is {values.get('GI_CAP_FRAC_MASK')}, the capture row says '{bare(cap_cell)}'")
    if values.get("GI_NS_MASK") != spec.registers[spec.by_name("PHC_STEP_NS")][3]:
        problems.append("GI_NS_MASK differs from the PHC_STEP_NS field")

    # The testbench register model must agree as well
    for address, (name, access, reset, mask, _) in spec.registers.items():
        model = regs.MAPPED.get(address)
        if model is None:
            problems.append(f"the register model lacks {name} at {address:#05x}")
            continue
        numeric = reset if isinstance(reset, int) else model[1]
        if model[0] != access or model[1] != numeric or (access in ("RW", "W1C") and model[2] != mask):
            problems.append(f"{name}: the register model has {model}, the specification {(access, reset, mask)}")
    problems += [f"the register model maps {address:#05x}, the specification does not"
                 for address in regs.MAPPED if address not in spec.registers]
    return problems


def load():
    return compile_header(), Spec(SPEC.read_text())


def expected_after_reset(env, address, spec):
    """Value a register holds after reset; STATUS already shows the synchronized link_up."""
    reset = spec.registers[address][2]
    if reset == "link_up":
        return env.link & 0xFF
    return reset


@cocotb.test()
async def header_matches_specification(dut):
    """The header compiles on its own and names every register, field, counter and interrupt bit of the tables."""

    async def body(env):
        values, spec = load()
        env.log.info("header program printed %d values, the specification maps %d words", len(values), len(spec.registers))
        for problem in agreement(values, spec):
            env.error(problem)

    await run(dut, body, 1701, 2_000)


@cocotb.test()
async def header_reset_and_access(dut):
    """Through the header's addresses: reset values, RW masks, refused writes, counters cleared by a write."""

    async def body(env):
        values, spec = load()
        header = header_registers(values)
        addresses = sorted(header)
        rng = env.rng

        # Reset values; the snapshot seconds last, because reading it refreshes the snapshot
        for address in [a for a in addresses if a != values["GI_REG_PHC_TIME_SEC_LO"]] + [values["GI_REG_PHC_TIME_SEC_LO"]]:
            if spec.registers.get(address, ("", "WO"))[1] == "WO":
                continue
            value, slverr, cycle = await env.apb.access(address)
            expected = expected_after_reset(env, address, spec)
            if address == values["GI_REG_PHC_TIME_SEC_LO"]:
                expected = env.phc.time(cycle)[0]
            if slverr or value != expected:
                env.error(f"{header[address]} reads {value:#x} (slverr {slverr}) after reset, expected {expected:#x}")

        # RW fields: all ones read back exactly the field mask, all zeros read 0
        addresses = [a for a in addresses if a in spec.registers]
        writable = [a for a in addresses if spec.registers[a][1] == "RW"]
        intervals = [values[f"GI_REG_PDLY_INTERVAL({p})"] for p in range(NUM_PORTS)]
        configs = [values[f"GI_REG_PDLY_CFG({p})"] for p in range(NUM_PORTS)]
        slew_cycles = values["GI_REG_PHC_SLEW_CYCLES"]
        # The interval is written before the enable and cleared after it, so that no requester fires
        order = intervals + [a for a in writable if a not in intervals + configs] + configs
        for pattern in (FULL, 0):
            sequence = order if pattern else list(reversed(order))
            written = {}
            for address in sequence:
                written[address] = await env.write(address, pattern)
            for address in sequence:
                mask = spec.registers[address][3]
                value, _, cycle = await env.apb.access(address)
                expected = pattern & mask
                if address == slew_cycles and pattern:
                    expected = max(0, written[address] + pattern - cycle + 1)
                if value != expected:
                    env.error(f"{header[address]} written {pattern:#x} reads {value:#x}, expected {expected:#x}")

        # Write-only and W1C words read 0
        for address in (values["GI_REG_PHC_CMD"], values["GI_REG_INT_STATUS"]):
            _, slverr, _ = await env.apb.access(address, write=True, data=0)
            value, read_error, _ = await env.apb.access(address)
            if slverr or read_error or value:
                env.error(f"{header[address]}: write slverr {slverr}, read slverr {read_error}, reads {value:#x}")

        # Traffic so that counters hold something to clear
        env.fabric.routes = {port: 1 << (port ^ 1) for port in range(NUM_PORTS)}
        for port in range(NUM_PORTS):
            env.mac_rx.send(port, one_step(env, port, rng.choice(ONE_STEP_SHAPES), domain=0))
        await env.drain()
        counters = [a for a in addresses if spec.registers[a][1] == "CNT"]
        held = {}
        for address in counters:
            value = await env.read(address)
            if value:
                held[address] = value
        if len(held) < 2 * NUM_PORTS:
            env.error(f"test setup: only {len(held)} counters advanced")

        # PSTRB other than 0xF is refused, on counters as on RW registers
        before = {a: await env.read(a) for a in writable if a != slew_cycles}
        for address in list(before) + list(held):
            strb = rng.choice((0x0, 0x1, 0x3, 0x7, 0x8, 0xC, 0xE))
            _, slverr, _ = await env.apb.access(address, write=True, data=rng.getrandbits(32), strb=strb)
            if not slverr:
                env.error(f"write to {header[address]} with PSTRB {strb:#x} answered without PSLVERR")
        for address, value in list(before.items()) + list(held.items()):
            seen = await env.read(address)
            if seen != value:
                env.error(f"{header[address]} reads {seen:#x} after a refused partial write, held {value:#x}")

        # Read-only words refuse writes and keep their value; counters clear without PSLVERR
        read_only = [a for a in addresses if spec.registers[a][1] == "RO" and a != values["GI_REG_PHC_TIME_SEC_LO"]]
        await env.read(values["GI_REG_PHC_TIME_SEC_LO"])
        kept = {a: await env.read(a) for a in read_only}
        for address in read_only + [values["GI_REG_PHC_TIME_SEC_LO"]]:
            _, slverr, _ = await env.apb.access(address, write=True, data=FULL)
            if not slverr:
                env.error(f"write to read-only {header[address]} answered without PSLVERR")
        for address, value in kept.items():
            seen = await env.read(address)
            if seen != value:
                env.error(f"read-only {header[address]} reads {seen:#x} after a refused write, held {value:#x}")
        for address in held:
            _, slverr, cycle = await env.apb.access(address, write=True, data=rng.getrandbits(32))
            env.mirror(address, 0, cycle)
            value = await env.read(address)
            if slverr or value:
                env.error(f"counter {header[address]}: clearing write slverr {slverr}, then reads {value}")

        # Unmapped words of the header's map, and unaligned addresses next to mapped ones
        unmapped = [a for a in range(0, 0x1000, 4) if a not in header]
        for address in unmapped:
            value, slverr, _ = await env.apb.access(address)
            _, write_error, _ = await env.apb.access(address, write=True, data=FULL)
            if not slverr or value or not write_error:
                env.error(f"unmapped {address:#05x}: reads {value:#x}, read slverr {slverr}, write slverr {write_error}")
        for address in rng.sample(addresses, 24):
            for offset in (1, 2, 3):
                value, slverr, _ = await env.apb.access(address + offset)
                _, write_error, _ = await env.apb.access(address + offset, write=True, data=FULL)
                if not slverr or value or not write_error:
                    env.error(f"unaligned {address + offset:#05x}: reads {value:#x}, slverr {slverr} {write_error}")
        for address, value in before.items():
            seen = await env.read(address)
            if seen != value:
                env.error(f"{header[address]} reads {seen:#x} after refused accesses, held {value:#x}")
        env.log.info("%d header words, %d unmapped, %d counters cleared", len(addresses), len(unmapped), len(held))

    await run(dut, body, 1702, 60_000)


@cocotb.test()
async def header_fields_reach_design(dut):
    """Fields written with the header's masks and shifts show at the ports: calibration, rate, PPS, steps, domains."""

    async def body(env):
        values, _ = load()
        rng = env.rng

        def field(stem, value):
            mask, shift = header_field(values, stem)
            return (value << (shift or 0)) & mask

        # Domain entry through the header's field macros
        number = 0x5A
        word = field("GI_DOMAIN_NUMBER", number) | values["GI_DOMAIN_VALID"]
        await env.write(values["GI_REG_DOMAIN_CFG(2)"], word)
        rate = (1 << 40) + rng.randrange(1 << 30)
        await env.write(values["GI_REG_DOMAIN_RR_LO(2)"], rate & FULL)
        await env.write(values["GI_REG_DOMAIN_RR_HI(2)"], field("GI_RR_HI", rate >> 32))
        if env.cfg.domains[2].number != number or env.cfg.domains[2].rr != rate:
            env.error("test setup: the mirrored domain entry does not follow the header's fields")

        # Calibration of one port pair, then one-step Syncs whose corrections the scoreboard holds to it
        source, dest = 4, 5
        env.fabric.routes = {source: 1 << dest}
        await env.write(values[f"GI_REG_PORT_MODE({source})"], values["GI_PORT_MODE_P2P"])
        await env.write(values[f"GI_REG_RX_LATENCY({source})"], rng.randrange(100 << 16))
        await env.write(values[f"GI_REG_ASYMMETRY({source})"], -rng.randrange(20 << 16) & FULL)
        await env.write(values[f"GI_REG_LINK_DELAY({source})"], rng.randrange(300 << 16))
        await env.write(values[f"GI_REG_TX_LATENCY({dest})"], rng.randrange(100 << 16))
        corrected = values[f"GI_REG_COUNTER({dest},{values['GI_CNT_TX_CORRECTED']})"]
        known = values[f"GI_REG_COUNTER({source},{values['GI_CNT_RX_PTP_FRAMES']})"]
        unknown = values[f"GI_REG_COUNTER({source},{values['GI_CNT_RX_UNKNOWN_DOMAIN']})"]
        for _ in range(4):
            env.mac_rx.send(source, env.ptp_frame(source, domain=number, cf=rng.randrange(1 << 32)))
        env.mac_rx.send(source, env.ptp_frame(source, domain=number + 1))
        await env.drain()
        counts = [await env.read(address) for address in (corrected, known, unknown)]
        if counts != [4, 5, 1]:
            env.error(f"tx_corrected, rx_ptp_frames and rx_unknown_domain read {counts}, expected [4, 5, 1]")
        if not env.sb.corrections:
            env.error("no correction reached the scoreboard")

        # PPS_WIDTH shapes the pulse
        env.watch_irq = True
        width = 5
        await env.write(values["GI_REG_PPS_WIDTH"], width)
        await env.write(values["GI_REG_INT_ENABLE"], values["GI_INT_PPS"])
        begin = env.cycle
        await step_to_boundary(env, 120)
        await env.wait_cycles(120 + env.mac_tx.rl + 40)
        rise = env.phc.first_rollover(begin + 1, env.cycle)
        high = [n for n in range(rise - 2, rise + width + 4) if env.pps_high.get(n)]
        if high != list(range(rise, rise + width)):
            env.error(f"pps_out high in {high}, expected cycles {rise} to {rise + width - 1}")
        if env.irq_trace.get(rise + 2) != 1:
            env.error("irq did not follow the pps bit enabled through the header")
        await env.write(values["GI_REG_INT_STATUS"], values["GI_INT_PPS"])

        # Frequency word and a step, read back through the header's snapshot layout
        await env.write(values["GI_REG_PHC_FREQ"], rng.randrange(1 << 24))
        await step(env, 3, 400_000_000)
        await env.wait_cycles(2 * env.mac_tx.rl)
        cycle, words = await snapshot(env)
        check_snapshot(env, cycle, words, "header layout: ")
        epoch = (words[1] & values["GI_EPOCH_MASK"]) >> values["GI_EPOCH_SHIFT"]
        seconds = ((words[1] & values["GI_SEC_HI_MASK"]) >> values["GI_SEC_HI_SHIFT"]) << 32 | words[0]
        if epoch != env.phc.epoch(cycle) or seconds != env.phc.time(cycle)[0] or words[2] & ~values["GI_NS_MASK"]:
            env.error(f"snapshot through the header's fields: epoch {epoch}, seconds {seconds}, words {words}")

        # Servo enable and domain field through SERVO_CFG reads back as composed
        servo = values["GI_SERVO_CFG_ENABLE"] | field("GI_SERVO_CFG_DOMAIN", 2) | values["GI_SERVO_CFG_PATH_DELAY_REG"]
        await env.write(values["GI_REG_SERVO_CFG"], servo)
        if await env.read(values["GI_REG_SERVO_CFG"]) != servo:
            env.error("SERVO_CFG does not read back the fields composed from the header")
        await env.write(values["GI_REG_SERVO_CFG"], 0)

    await run(dut, body, 1703, 30_000)

