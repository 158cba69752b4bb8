#!/usr/bin/env python3
"""Convert a Spike commit log to the testbench commit-log form, and compare the two."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict

CAUSES = {
    "trap_instruction_address_misaligned": 0,
    "trap_instruction_access_fault": 1,
    "trap_illegal_instruction": 2,
    "trap_breakpoint": 3,
    "trap_load_address_misaligned": 4,
    "trap_load_access_fault": 5,
    "trap_store_address_misaligned": 6,
    "trap_store_access_fault": 7,
    "trap_user_ecall": 8,
    "trap_supervisor_ecall": 8,
    "trap_machine_ecall": 8,
}
ECALL = 0x00000073

RE_DISASM = re.compile(r"^core\s+\d+: 0x([0-9a-f]{16}) \(0x([0-9a-f]{8})\) .*$")
RE_COMMIT = re.compile(r"^core\s+\d+: \d 0x([0-9a-f]{16}) \(0x([0-9a-f]{8})\)(.*)$")
RE_EXCEPTION = re.compile(r"^core\s+\d+: exception (\w+), epc 0x([0-9a-f]{16})$")
RE_TVAL = re.compile(r"^core\s+\d+:\s+tval 0x[0-9a-f]+$")
RE_SYMBOL = re.compile(r"^core\s+\d+: >>>>\s+\S+$")
RE_TB = re.compile(
    r"^(?:(C) (\d+) (\d+) ([0-9a-f]{16}) ([0-9a-f]{8}) (-|[xf]\d+=[0-9a-f]{16})"
    r"|(T) (\d+) (\d+) ([0-9a-f]{16}) ([0-9a-f]{8}) (\d+)"
    r"|(S) (\d+) (\d+) ([0-9a-f]{16}) ([0-9a-f]{2}) ([0-9a-f]{16}))$"
)


class LogError(Exception):
    pass


def symbols(elf, nm):
    out = subprocess.run([nm, elf], check=True, capture_output=True, text=True).stdout
    table = {}
    for line in out.splitlines():
        fields = line.split()
        if len(fields) == 3:
            table[fields[2]] = int(fields[0], 16)
    for name in ("_start", "_spike_entry", "_spike_trap_end"):
        if name not in table:
            raise LogError(f"{elf}: symbol {name} missing")
    return table


def parse_writes(rest, where):
    """Register and memory fields of a Spike commit line."""
    tokens = rest.split()
    regs = []
    mems = []
    i = 0
    while i < len(tokens):
        tok = tokens[i]
        if re.fullmatch(r"[xf]\d+", tok) and i + 1 < len(tokens):
            regs.append((tok, int(tokens[i + 1], 16)))
            i += 2
        elif re.fullmatch(r"c\d+_\w+", tok) and i + 1 < len(tokens):
            i += 2
        elif tok == "mem" and i + 1 < len(tokens):
            addr = int(tokens[i + 1], 16)
            if i + 2 < len(tokens) and tokens[i + 2].startswith("0x"):
                mems.append((addr, int(tokens[i + 2], 16)))
                i += 3
            else:
                mems.append((addr, None))
                i += 2
        else:
            raise LogError(f"{where}: cannot parse '{tok}'")
    return regs, mems


def store_event(insn, mems, where):
    opcode = insn & 0x7F
    if opcode not in (0x23, 0x27):
        return None
    writes = [m for m in mems if m[1] is not None]
    if len(writes) != 1:
        raise LogError(f"{where}: store without exactly one memory write")
    size = 1 << ((insn >> 12) & 3)
    addr, value = writes[0]
    offset = addr & 7
    mask = ((1 << size) - 1) << offset
    data = (value & ((1 << (8 * size)) - 1)) << (8 * offset)
    return addr, mask, data


def convert(args):
    table = symbols(args.elf, args.nm)
    start = table["_start"]
    harness_lo = table["_spike_entry"]
    harness_hi = table["_spike_trap_end"]
    out = []
    insn_at = {}
    xregs = [0] * 32
    started = False
    finished = False
    seq = 0
    with open(args.log) as log:
        for number, raw in enumerate(log, 1):
            line = raw.rstrip("\n")
            where = f"{args.log}:{number}"
            if not line.strip():
                continue
            m_dis = RE_DISASM.match(line)
            m_com = RE_COMMIT.match(line)
            m_exc = RE_EXCEPTION.match(line)
            if m_dis:
                insn_at[int(m_dis.group(1), 16)] = int(m_dis.group(2), 16)
                continue
            if RE_TVAL.match(line) or RE_SYMBOL.match(line):
                continue
            if not (m_com or m_exc):
                raise LogError(f"{where}: unparsed line")
            if finished:
                continue
            if m_com:
                pc = int(m_com.group(1), 16)
                insn = int(m_com.group(2), 16)
                regs, mems = parse_writes(m_com.group(3), where)
                if not started:
                    started = pc == start
                    if not started:
                        continue
                if harness_lo <= pc < harness_hi:
                    continue
                dst = "-"
                for name, value in regs:
                    if name == "x0":
                        continue
                    if dst != "-":
                        raise LogError(f"{where}: two register writes")
                    dst = f"{name}={value:016x}"
                    if name == "x17":
                        xregs[17] = value
                out.append(f"C {seq} {args.thread} {pc:016x} {insn:08x} {dst}")
                store = store_event(insn, mems, where)
                if store:
                    out.append(f"S {seq} {args.thread} {store[0]:016x} {store[1]:02x} {store[2]:016x}")
                seq += 1
                continue
            name = m_exc.group(1)
            pc = int(m_exc.group(2), 16)
            if not started:
                raise LogError(f"{where}: trap before _start")
            if harness_lo <= pc < harness_hi:
                raise LogError(f"{where}: trap inside the Spike harness")
            if name not in CAUSES:
                raise LogError(f"{where}: unknown trap {name}")
            if pc not in insn_at:
                raise LogError(f"{where}: trap at {pc:016x} with no instruction line")
            insn = insn_at[pc]
            cause = CAUSES[name]
            # Region markers are custom-0 instructions that Spike does not know
            if cause == 2 and insn & 0x7F == 0x0B and (insn >> 12) & 7 in (0, 1):
                out.append(f"C {seq} {args.thread} {pc:016x} {insn:08x} -")
            else:
                out.append(f"T {seq} {args.thread} {pc:016x} {insn:08x} {cause}")
                if insn == ECALL and xregs[17] == 93:
                    finished = True
            seq += 1
    if not started:
        raise LogError(f"{args.log}: _start never reached")
    if not finished:
        raise LogError(f"{args.log}: no exit ECALL")
    with open(args.output, "w") as f:
        f.write("\n".join(out) + "\n")
    return 0


def read_tb_log(path):
    """Per-thread instruction and store events of a commit log."""
    insns = defaultdict(list)
    stores = defaultdict(list)
    with open(path) as log:
        for number, raw in enumerate(log, 1):
            line = raw.strip()
            if not line:
                continue
            m = RE_TB.match(line)
            if not m:
                raise LogError(f"{path}:{number}: unparsed line")
            g = m.groups()
            if g[0]:
                insns[int(g[2])].append(("C", int(g[3], 16), int(g[4], 16), g[5], number))
            elif g[6]:
                insns[int(g[8])].append(("T", int(g[9], 16), int(g[10], 16), g[11], number))
            else:
                stores[int(g[14])].append((int(g[15], 16), int(g[16], 16), int(g[17], 16), number))
    return insns, stores


def byte_history(stores):
    history = defaultdict(list)
    for addr, mask, data, _ in stores:
        base = addr & ~7
        for i in range(8):
            if mask >> i & 1:
                history[base + i].append((data >> (8 * i)) & 0xFF)
    return history


def same_insn(tb, ref):
    if tb[1] != ref[1] or tb[2] != ref[2]:
        return False
    if tb[2] == ECALL:
        return True
    return tb[0] == ref[0] and tb[3] == ref[3]


def compare(args):
    tb_insns, tb_stores = read_tb_log(args.log)
    refs = {}
    for item in args.ref:
        thread, _, path = item.partition("=")
        refs[int(thread)] = path
    failed = 0
    passed = 0
    for thread in sorted(set(tb_insns) | set(tb_stores)):
        if thread not in refs:
            print(f"thread {thread}: commits in {args.log} but no reference log given")
            failed += 1
    for thread, path in sorted(refs.items()):
        ref_insns, ref_stores = read_tb_log(path)
        ref_i = ref_insns.get(thread, [])
        got_i = tb_insns.get(thread, [])
        problems = []
        for k, ref in enumerate(ref_i):
            if k >= len(got_i):
                problems.append(f"missing commits from pc {ref[1]:016x} ({len(ref_i) - k} left)")
                break
            got = got_i[k]
            if not same_insn(got, ref):
                problems.append(
                    f"line {got[4]}: {got[0]} {got[1]:016x} {got[2]:08x} {got[3]}, "
                    f"expected {ref[0]} {ref[1]:016x} {ref[2]:08x} {ref[3]}"
                )
                if got[1] != ref[1]:
                    break
        if len(got_i) > len(ref_i):
            problems.append(f"{len(got_i) - len(ref_i)} commits after the exit")
        got_s = tb_stores.get(thread, [])
        exp_s = ref_stores.get(thread, [])
        if len(got_s) != len(exp_s):
            problems.append(f"{len(got_s)} stores performed, expected {len(exp_s)}")
        got_h = byte_history(got_s)
        exp_h = byte_history(exp_s)
        for addr in sorted(set(got_h) | set(exp_h)):
            if got_h.get(addr) != exp_h.get(addr):
                problems.append(f"byte {addr:016x}: writes {got_h.get(addr)}, expected {exp_h.get(addr)}")
                break
        if problems:
            failed += 1
            print(f"thread {thread}: FAIL against {path}")
            for p in problems[:10]:
                print(f"  {p}")
        else:
            passed += 1
            print(f"thread {thread}: {len(ref_i)} instructions and {len(exp_s)} stores match {path}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed or not refs else 0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    sub = parser.add_subparsers(dest="command", required=True)
    conv = sub.add_parser("convert", help="Spike log to commit-log form")
    conv.add_argument("log")
    conv.add_argument("--elf", required=True)
    conv.add_argument("--nm", default="riscv64-unknown-elf-nm")
    conv.add_argument("--thread", type=int, default=0)
    conv.add_argument("-o", "--output", required=True)
    comp = sub.add_parser("compare", help="testbench commit log against converted Spike logs")
    comp.add_argument("log")
    comp.add_argument("--ref", action="append", default=[], metavar="THREAD=FILE", required=True)
    args = parser.parse_args()
    try:
        return convert(args) if args.command == "convert" else compare(args)
    except (LogError, OSError, ValueError, subprocess.CalledProcessError) as err:
        print(f"error: {err}", file=sys.stderr)
        return 2


if __name__ == "__main__":
    sys.exit(main())
