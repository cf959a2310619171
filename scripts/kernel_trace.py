#!/usr/bin/env python3
"""Build the C kernels and record their committed-PC traces."""

# The traces come from QEMU user mode, which stands in for Spike because Spike is not
# packaged for the build machines.

import argparse
import re
import shutil
import subprocess
import sys
from pathlib import Path

KERNEL_DIR = Path(__file__).resolve().parent.parent / "dv" / "tests" / "cases" / "kernels"
KERNELS = ["conv_int8", "fir", "quicksort", "kalman"]
CC = "riscv64-unknown-elf-gcc"
OBJCOPY = "riscv64-unknown-elf-objcopy"
NM = "riscv64-unknown-elf-nm"
READELF = "riscv64-unknown-elf-readelf"
QEMU = "qemu-riscv64"
CFLAGS = ["-O2", "-march=rv64gc", "-mabi=lp64d", "-nostdlib", "-static"]
MIN_INSTRUCTIONS = 10000
MAX_INSTRUCTIONS = 40000

# One line of QEMU's exec log: CPU, host TB address, then cs_base/pc/flags/cflags and a symbol.
TRACE_LINE = re.compile(
    r"^Trace (\d+): 0x[0-9a-f]+ \[([0-9a-f]{8})/([0-9a-f]{16})/([0-9a-f]{8})/([0-9a-f]{8})\] ?(\S*)$"
)
ECALL = 0x00000073


class TraceError(Exception):
    pass


def run(command, **kwargs):
    result = subprocess.run(command, capture_output=True, text=True, **kwargs)
    if result.returncode != 0:
        raise TraceError(f"{command[0]} failed ({result.returncode}): {result.stderr.strip()}")
    return result.stdout


def read_image(hex_path):
    memory = {}
    address = None
    for number, line in enumerate(hex_path.read_text().splitlines(), 1):
        for token in line.split():
            if token.startswith("@"):
                address = int(token[1:], 16)
            elif re.fullmatch(r"[0-9A-Fa-f]{2}", token) and address is not None:
                memory[address] = int(token, 16)
                address += 1
            else:
                raise TraceError(f"{hex_path.name} line {number}: cannot parse {token!r}")
    return memory


def halfword(memory, pc):
    if pc not in memory or pc + 1 not in memory:
        raise TraceError(f"PC {pc:#x} is outside the image")
    return memory[pc] | memory[pc + 1] << 8


def instruction(memory, pc):
    low = halfword(memory, pc)
    if low & 3 != 3:
        return low, 2
    return low | halfword(memory, pc + 2) << 16, 4


def is_transfer(bits, length):
    if length == 4:
        return bits & 0x7F in (0b1100011, 0b1101111, 0b1100111)
    quadrant = bits & 3
    funct3 = bits >> 13
    if quadrant == 1 and funct3 in (0b101, 0b110, 0b111):
        return True
    # C.JR and C.JALR
    return quadrant == 2 and funct3 == 0b100 and (bits >> 2) & 0x1F == 0 and (bits >> 7) & 0x1F != 0


def parse_exec_log(log_path):
    pcs = []
    for number, line in enumerate(log_path.read_text().splitlines(), 1):
        match = TRACE_LINE.match(line)
        if not match:
            raise TraceError(f"{log_path.name} line {number}: unparsed: {line!r}")
        pcs.append(int(match.group(3), 16))
    return pcs


def symbol_address(elf, name):
    for line in run([NM, str(elf)]).splitlines():
        fields = line.split()
        if len(fields) == 3 and fields[2] == name:
            return int(fields[0], 16)
    raise TraceError(f"symbol {name} not found in {elf.name}")


def entry_address(elf):
    match = re.search(r"Entry point address:\s+0x([0-9a-f]+)", run([READELF, "-h", str(elf)]))
    if not match:
        raise TraceError(f"no entry point in {elf.name}")
    return int(match.group(1), 16)


def build_kernel(name, build):
    elf = build / f"{name}.elf"
    hex_path = build / f"{name}.hex"
    log_path = build / f"{name}.exec.log"
    trace_path = build / f"{name}.trace"
    boot_path = build / f"{name}.boot"

    # Compile and make the image
    run([CC, *CFLAGS, "-o", str(elf), str(KERNEL_DIR / "crt0.S"), str(KERNEL_DIR / f"{name}.c")])
    run([OBJCOPY, "-O", "verilog", str(elf), str(hex_path)])
    boot = entry_address(elf)
    exit_pc = symbol_address(elf, "kernel_exit")
    boot_path.write_text(f"{boot:010x}\n")

    # Run one instruction per block without chaining, so every executed PC is logged
    if log_path.exists():
        log_path.unlink()
    result = subprocess.run(
        [QEMU, "-one-insn-per-tb", "-d", "exec,nochain", "-D", str(log_path), str(elf)],
        capture_output=True,
        text=True,
        timeout=300,
    )
    if result.returncode != 0:
        raise TraceError(f"kernel exited with status {result.returncode}")
    pcs = parse_exec_log(log_path)

    # Check the trace against the image
    memory = read_image(hex_path)
    if not pcs:
        raise TraceError("empty trace")
    if pcs[0] != boot:
        raise TraceError(f"trace starts at {pcs[0]:#x}, entry is {boot:#x}")
    if pcs[-1] != exit_pc or instruction(memory, exit_pc) != (ECALL, 4):
        raise TraceError(f"trace ends at {pcs[-1]:#x}, not at the exit call {exit_pc:#x}")
    for index in range(len(pcs) - 1):
        bits, length = instruction(memory, pcs[index])
        if pcs[index + 1] != pcs[index] + length and not is_transfer(bits, length):
            raise TraceError(f"trace jumps from {pcs[index]:#x} to {pcs[index + 1]:#x} without a transfer")
    if not MIN_INSTRUCTIONS <= len(pcs) <= MAX_INSTRUCTIONS:
        raise TraceError(f"{len(pcs)} instructions, outside {MIN_INSTRUCTIONS} to {MAX_INSTRUCTIONS}")

    trace_path.write_text("".join(f"{pc:010x}\n" for pc in pcs))
    return len(pcs), boot


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("build", type=Path, help="output folder")
    parser.add_argument("kernels", nargs="*", default=KERNELS, help="kernel names")
    args = parser.parse_args()

    # Every tool must be present
    missing = [tool for tool in (CC, OBJCOPY, NM, READELF, QEMU) if shutil.which(tool) is None]
    if missing:
        print(f"missing tools: {' '.join(missing)}")
        print(f"0 passed, {len(args.kernels)} failed")
        return 1

    args.build.mkdir(parents=True, exist_ok=True)
    passed = 0
    failed = 0
    for name in args.kernels:
        try:
            count, boot = build_kernel(name, args.build)
        except (TraceError, OSError, subprocess.TimeoutExpired) as error:
            print(f"FAIL {name}: {error}")
            failed += 1
            continue
        print(f"PASS {name}: {count} instructions from {boot:#x}")
        passed += 1
    print(f"{passed} passed, {failed} failed")
    return 0 if failed == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
