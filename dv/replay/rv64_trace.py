#!/usr/bin/env python3
"""Builds an RV64 program, runs it on qemu-riscv64 and writes its memory trace."""

import argparse
import os
import re
import shutil
import subprocess
import sys

CC = "riscv64-unknown-elf-gcc"
EMULATOR = "qemu-riscv64"
PACKAGES = {CC: "gcc-riscv64-unknown-elf", EMULATOR: "qemu-user"}

# The programs are linked at 2 GiB and run with translation off, so the
# physical address of every access is its virtual address
LINK_ADDRESS = 0x80000000
PA_LIMIT = 1 << 40

CFLAGS = [
    "-O2", "-march=rv64imac", "-mabi=lp64", "-mcmodel=medany", "-mno-relax",
    "-ffreestanding", "-fno-builtin", "-fno-tree-loop-distribute-patterns",
    "-nostdlib", "-nostartfiles", "-static", f"-Wl,-Ttext=0x{LINK_ADDRESS:x}",
]

LOADS = {"lb": (1, 1), "lh": (2, 1), "lw": (4, 1), "ld": (8, 0),
         "lbu": (1, 0), "lhu": (2, 0), "lwu": (4, 0)}
STORES = {"sb": 1, "sh": 2, "sw": 4, "sd": 8}

INSN = re.compile(r"^0x([0-9a-f]+):\s+[0-9a-f]+\s+(\S+)\s*(.*)$")
PC = re.compile(r"^ pc\s+([0-9a-f]+)\s*$")
REG = re.compile(r"x(\d+)/(\w+)\s+([0-9a-f]+)")
OPERANDS = re.compile(r"^(\w+),(-?\d+)\((\w+)\)$")
MEMORY_HINT = re.compile(r"(c\.)?(f?l[bhwdq]u?|f?s[bhwdq]|lr\..*|sc\..*|amo.*)")


class TraceError(Exception):
    pass


def need_tools():
    missing = [tool for tool in PACKAGES if shutil.which(tool) is None]
    if missing:
        names = " ".join(PACKAGES[tool] for tool in missing)
        raise TraceError(f"missing {' '.join(missing)} (Debian packages: {names})")


def build(sources, elf):
    command = [CC, *CFLAGS, "-o", elf, *sources, "-lgcc"]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise TraceError(f"build failed:\n{' '.join(command)}\n{result.stderr}")


def emulate(elf, log):
    # One instruction per block and no chaining, so the register dump comes
    # before every instruction that runs
    command = [EMULATOR, "-one-insn-per-tb", "-d", "in_asm,cpu,nochain", "-D", log, elf]
    result = subprocess.run(command, capture_output=True, text=True, timeout=120)
    if result.returncode != 0:
        raise TraceError(f"{elf} exited with {result.returncode} on the emulator, so its "
                         f"self-check failed\n{result.stderr}")


class Registers:
    """One register dump, kept as text and read a line at a time on demand."""

    def __init__(self, pc):
        self.pc = pc
        self.lines = []

    def __getitem__(self, number):
        line = self.lines[number // 4] if number // 4 < len(self.lines) else ""
        for found, _, value in REG.findall(line):
            if int(found) == number:
                return int(value, 16)
        raise TraceError(f"register dump at pc 0x{self.pc:x} has no x{number}")


def read_log(log):
    """Disassembly by PC and the register file before each executed instruction."""
    text = {}
    steps = []
    names = {}
    state = None
    with open(log) as lines:
        for line in lines:
            if line.startswith(" x"):
                if state is None:
                    raise TraceError("register line before the first PC")
                state.lines.append(line)
                if len(steps) == 1:
                    for number, name, _ in REG.findall(line):
                        names[name] = int(number)
                continue
            m = PC.match(line)
            if m:
                state = Registers(int(m.group(1), 16))
                steps.append((state.pc, state))
                continue
            m = INSN.match(line)
            if m:
                text[int(m.group(1), 16)] = (m.group(2), m.group(3).strip())
    if len(names) != 32:
        raise TraceError(f"the first register dump names {len(names)} registers, not 32")

    # A log cut short would drop the tail of the trace without a word
    if not steps or text.get(steps[-1][0], ("",))[0] != "ecall":
        raise TraceError("the log does not end at the exit call")
    return text, steps, names


def register(names, name, pc):
    if name not in names:
        raise TraceError(f"unknown register {name} at pc 0x{pc:x}")
    return names[name]


def trace_ops(text, steps, names):
    ops = []
    for index, (pc, regs) in enumerate(steps):
        if pc not in text:
            raise TraceError(f"no disassembly for pc 0x{pc:x}")
        mnemonic, operands = text[pc]
        if mnemonic not in LOADS and mnemonic not in STORES:
            if MEMORY_HINT.fullmatch(mnemonic):
                raise TraceError(f"memory instruction {mnemonic} at pc 0x{pc:x} is not replayed")
            continue
        m = OPERANDS.match(operands)
        if not m:
            raise TraceError(f"cannot read operands '{operands}' of {mnemonic} at pc 0x{pc:x}")
        data_reg = register(names, m.group(1), pc)
        base_reg = register(names, m.group(3), pc)
        address = (regs[base_reg] + int(m.group(2))) & (2**64 - 1)
        if mnemonic in LOADS:
            size, sign = LOADS[mnemonic]
            if data_reg == 0:
                raise TraceError(f"load to x0 at pc 0x{pc:x} leaves no value to check")
            if index + 1 >= len(steps):
                raise TraceError(f"load at pc 0x{pc:x} is the last logged instruction")
            value = steps[index + 1][1][data_reg]
            ops.append(("L", size, sign, address, value, pc))
        else:
            size = STORES[mnemonic]
            data = regs[data_reg] & ((1 << (8 * size)) - 1)
            ops.append(("S", size, 0, address, data, pc))
    return ops


def initial_words(ops):
    """Initial bytes from every load that reads a byte before the trace writes
    it, checked for agreement with every later load of the same byte."""
    known = {}
    first = {}
    for number, (kind, size, sign, address, value, pc) in enumerate(ops):
        if address + size > PA_LIMIT:
            raise TraceError(f"op {number} at pc 0x{pc:x}: address 0x{address:x} beyond 40 bits")
        for k in range(size):
            byte = (value >> (8 * k)) & 0xff
            where = address + k
            if kind == "S":
                known[where] = byte
            elif where not in known:
                known[where] = byte
                first[where] = byte
            elif known[where] != byte:
                raise TraceError(
                    f"op {number} at pc 0x{pc:x}: load of 0x{address:x} reads byte 0x{byte:02x} "
                    f"at 0x{where:x}, the trace holds 0x{known[where]:02x}")
    words = {}
    for where, byte in first.items():
        words[where & ~7] = words.get(where & ~7, 0) | byte << (8 * (where & 7))
    return words


def write_trace(path, source_names, ops, words):
    loads = sum(1 for op in ops if op[0] == "L")
    with open(path + ".tmp", "w") as out:
        out.write(f"# generated by dv/replay/rv64_trace.py from {', '.join(source_names)} "
                  f"with {CC} and {EMULATOR}\n")
        out.write("# I pa word | L size sign pa value pc | S size 0 pa data pc\n")
        for address in sorted(words):
            out.write(f"I {address:010x} {words[address]:016x}\n")
        for kind, size, sign, address, value, pc in ops:
            out.write(f"{kind} {size} {sign} {address:010x} {value:016x} {pc:x}\n")
        out.write(f"E {len(ops)} {loads} {len(words)}\n")
    os.replace(path + ".tmp", path)
    return loads


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True, help="trace file to write")
    parser.add_argument("--work", required=True, help="folder for the program and the log")
    parser.add_argument("--keep-log", action="store_true", help="keep the emulator's log")
    parser.add_argument("sources", nargs="+")
    args = parser.parse_args()

    os.makedirs(args.work, exist_ok=True)
    stem = os.path.splitext(os.path.basename(args.out))[0]
    elf = os.path.join(args.work, stem + ".elf")
    log = os.path.join(args.work, stem + ".qemu.log")
    try:
        need_tools()
        build(args.sources, elf)
        emulate(elf, log)
        text, steps, names = read_log(log)
        ops = trace_ops(text, steps, names)
        if not ops:
            raise TraceError("the program made no memory access")
        words = initial_words(ops)
        loads = write_trace(args.out, [os.path.basename(s) for s in args.sources], ops, words)
    except (TraceError, subprocess.TimeoutExpired) as error:
        print(f"rv64_trace: {stem}: {error}", file=sys.stderr)
        return 1
    finally:
        if not args.keep_log and os.path.exists(log):
            os.remove(log)
    print(f"rv64_trace: {stem}: {len(steps)} instructions, {len(ops)} memory ops "
          f"({loads} loads), {len(words)} initial words")
    return 0


if __name__ == "__main__":
    sys.exit(main())
