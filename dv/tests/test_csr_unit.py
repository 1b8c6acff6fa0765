# =============================================================================
# test_csr_unit.py : tol_csr register, table port and swap tests, tol_commit records
# =============================================================================
"""Drive tb_csr from scripts and check its log in Python.

Expected values come from the register map and table rules of the interface
specification, written out below, from zlib for the CRC and from numpy for
the record parities, never from the design.
"""

import random
import shutil
import subprocess
import zlib

import numpy as np
import pytest

import vsim

BUILD_NAME = "csr"
OUT = vsim.out_dir(BUILD_NAME)
SOURCES = [
    vsim.RTL / "tol_pkg.sv",
    vsim.RTL / "tol_fifo.sv",
    vsim.RTL / "tol_crc32.sv",
    vsim.RTL / "tol_ram_1r1w.sv",
    vsim.RTL / "tol_csr_counters.sv",
    vsim.RTL / "tol_csr_table.sv",
    vsim.RTL / "tol_csr_regs.sv",
    vsim.RTL / "tol_csr.sv",
    vsim.RTL / "tol_commit_mask.sv",
    vsim.RTL / "tol_commit.sv",
    vsim.TB / "tb_csr.sv",
]

# =============================================================================
# Specification: limits, registers, responses
# =============================================================================
N_MAX, M_MAX, W_MAX, G_MAX, K_MAX, NCP, MSG_WORDS = 1152, 576, 12, 36, 64, 32, 1152
NXW = (N_MAX + 63) // 64

OKAY, SLVERR, DECERR = 0, 2, 3

ID, VERSION, CTRL, STATUS = 0x000, 0x004, 0x008, 0x00C
IRQ_STATUS, IRQ_ENABLE, CRC_EXPECT, CRC_VALUE = 0x010, 0x014, 0x018, 0x01C
CODE_N, CODE_X, CODE_Z, CFG_WINDOW = 0x020, 0x024, 0x028, 0x02C
CFG_ALGO, CFG_ITER, CFG_LATENCY, CFG_BUDGET = 0x030, 0x034, 0x038, 0x03C
CFG_COST, CFG_INGEST, CFG_RATE, WINDOWS = 0x040, 0x044, 0x048, 0x04C
ROUNDS, LATENCY_MAX, ITER_LEN, COUNTER0 = 0x050, 0x054, 0x058, 0x100

ENABLE, FLUSH, DRAIN, SWAP, CRC_CLEAR = 1, 2, 4, 8, 16

# address: (access, reset value, writable bits)
REGISTERS = {
    ID: ("RO", 0x544F4C42, 0),
    VERSION: ("RO", 0x00010000, 0),
    CTRL: ("CTRL", 0, 0),
    STATUS: ("RO", 0, 0),
    IRQ_STATUS: ("W1C", 0, 0),
    IRQ_ENABLE: ("RW", 0, 0xFFFFF),
    CRC_EXPECT: ("RW", 0, 0xFFFFFFFF),
    CRC_VALUE: ("RO", 0, 0),
    CODE_N: ("RW", 0, 0x7FF),
    CODE_X: ("RW", 0, 0x7F3FF3FF),
    CODE_Z: ("RW", 0, 0x7F3FF3FF),
    CFG_WINDOW: ("RW", 0, 0x0F0F),
    CFG_ALGO: ("RW", 12 << 4, 0x71F7),
    CFG_ITER: ("RW", 24, 0xF0FFF),
    CFG_LATENCY: ("RW", 4608, 0xFFFF),
    CFG_BUDGET: ("RW", 144 | 160 << 16, 0xFFFFFFFF),
    CFG_COST: ("RW", 144 | 256 << 16, 0xFFFFFFFF),
    CFG_INGEST: ("RW", 8 | 3 << 4 | 256 << 8, 0xFFFFFF),
    CFG_RATE: ("RW", 384 | 8 << 16, 0xFFFFF),
    WINDOWS: ("RO", 0, 0),
    ROUNDS: ("RO", 0, 0),
    LATENCY_MAX: ("CLEAR", 0, 0),
    ITER_LEN: ("RO", 0, 0),
}
# counters of the fault classes and the two OSD classes, none behind IRQ bits 15 to 17
COUNTED = list(range(15)) + [18, 19]
for _class in COUNTED:
    REGISTERS[COUNTER0 + 4 * _class] = ("CLEAR", 0, 0)

FAULT = dict(CLIPPED=0, LEAK=1, MISSING=2, LATE=3, DUP_BEAT=4, MALFORMED=5, CORRUPT_TAG=6,
             RESYNC=7, OVERFLOW=8, CLAMPED=9, CRC=10, SWAP_REFUSE=11, UNCONVERGED=12,
             TABLE_WRITE=13, FLUSHED=14)
IRQ_WINDOW, IRQ_SWAP_DONE, IRQ_DRAIN = 15, 16, 17
OSD_CORRECTED, OSD_FAILED = 18, 19
IRQ_ALL = (1 << 20) - 1
# testbench event numbers of the inputs that are not classes
EVENT_LATENCY, EVENT_RECORD, EVENT_ROUNDS, EVENT_DRAIN_DONE = 32, 33, 34, 35

# reset values of the active configuration, in the order of the CFG log line
CFG_FIELDS = ("n m_x m_z k_x k_z g_x g_z w c sp flooding osd alpha beta cap restarts osc bound "
              "step iter zero tail").split()
CFG_RESET = dict(n=0, m_x=0, m_z=0, k_x=0, k_z=0, g_x=0, g_z=0, w=0, c=0, sp=0, flooding=0,
                 osd=0, alpha=12, beta=0, cap=24, restarts=0, osc=0, bound=4608, step=144,
                 iter=144, zero=256, tail=160)

# post-processing: CFG_ALGO.OSD, CODE_X/Z.COLW and the largest column weight it allows
ALGO_OSD = 1 << 2
COLW_SHIFT = 12
COLW_LIMIT = 8
REFUSAL_COLUMN = 4

# tables: number, words at the full size, owner in the testbench (3 = tol_commit)
TAB_ROW, TAB_CMAP, TAB_GROUP, TAB_LAYER, TAB_MASK, TAB_NOISE, TAB_COL = range(7)
TABLE_WORDS = {TAB_ROW: 2 * G_MAX * NCP, TAB_CMAP: M_MAX // 4, TAB_GROUP: G_MAX,
               TAB_LAYER: G_MAX * W_MAX // 4, TAB_MASK: K_MAX * NXW,
               TAB_NOISE: (N_MAX + M_MAX) // 4, TAB_COL: 2 * N_MAX}
INCR, FIXED, WRAP = 1, 0, 2


def table_address(copy, typ, table, index, byte=0):
    return copy << 19 | typ << 18 | table << 15 | index << 3 | byte


def owner_of(table, typ):
    if table == TAB_NOISE:
        return 0
    if table == TAB_MASK:
        return 3
    return 2 if typ else 1


def merge(old, data, strb, lanes=4):
    value = old
    for lane in range(lanes):
        if strb >> lane & 1:
            mask = 0xFF << (8 * lane)
            value = (value & ~mask) | (data & mask)
    return value


def strobe_mask(strb, lanes):
    return sum(0xFF << (8 * lane) for lane in range(lanes) if strb >> lane & 1)


def code_word(m, g, k, colw=0):
    return m | colw << COLW_SHIFT | g << 16 | k << 24


# =============================================================================
# Script and log
# =============================================================================
class Script:
    """Commands for tb_csr and the log lines they must produce."""

    def __init__(self):
        self.commands = []
        self.expected = []

    def add(self, text):
        self.commands.append(text)

    def expect(self, check, what):
        """check is the exact line or a function of the line returning an error or None."""
        self.expected.append((check, what))

    def expect_together(self, lines, what):
        """Lines of concurrent transfers: any interleaving, each transfer's lines in order."""
        count = len(lines)

        def check(seen, lines=lines):
            for tag in {line.split()[0] + line.split()[1] for line in lines}:
                mine = [line for line in lines if line.split()[0] + line.split()[1] == tag]
                theirs = [line for line in seen if line.split()[0] + line.split()[1] == tag]
                if mine != theirs:
                    return f"{tag}: got {theirs[:3]}..., expected {mine[:3]}..."
            return None
        self.expected.append((("together", count, check), what))

    # register port ----------------------------------------------------------
    def write(self, addr, data, strb=0xF, mode=0, resp=None, what=""):
        self.add(f"lw {addr:x} {data & 0xFFFFFFFF:x} {strb:x} {mode:x}")
        if resp is None:
            resp = OKAY if addr in REGISTERS else DECERR
        self.expect(f"B {resp}", what or f"write {addr:#05x}")

    def read(self, addr, value, resp=None, what=""):
        self.add(f"lr {addr:x}")
        if resp is None:
            resp = OKAY if addr in REGISTERS else DECERR
        self.expect(f"R {value:08x} {resp}", what or f"read {addr:#05x}")

    def read_any(self, addr, capture):
        self.add(f"lr {addr:x}")
        self.expect(capture, f"read {addr:#05x}")

    def read_write(self, raddr, old, waddr, data, strb=0xF, what=""):
        self.add(f"lrw {raddr:x} {waddr:x} {data:x} {strb:x}")
        self.expect(f"R {old:08x} {OKAY}", what or "same-cycle read")
        self.expect(f"B {OKAY}", what or "same-cycle write")

    def write_events(self, addr, data, strb, event_class, early, during, late, what=""):
        self.add(f"lwe {addr:x} {data:x} {strb:x} {event_class:x} {early:x} {during:x} {late:x}")
        self.expect(f"B {OKAY}", what or "write with events")

    def read_events(self, addr, value, event_class, early, during, late, what=""):
        self.add(f"lre {addr:x} {event_class:x} {early:x} {during:x} {late:x}")
        self.expect(f"R {value:08x} {OKAY}", what or "read with events")

    def write_read(self, waddr, data, raddr, value, gap, what=""):
        """A write, then a read handshaken gap cycles after it."""
        self.add(f"lwr {waddr:x} {data:x} f {raddr:x} {gap:x}")
        self.expect(f"R {value:08x} {OKAY}", what or f"read {gap} cycles after a write")
        self.expect(f"B {OKAY}", what or "write before a read")

    def background(self):
        self.add("bg")

    def join(self):
        self.add("join")

    def event(self, event_class, count):
        self.add(f"ev {event_class:x} {count:x}")

    def set(self, name, value):
        self.add(f"set {name} {value & 0xFFFFFFFF:x}")

    def pulse(self, name, value=0):
        self.add(f"pulse {name} {value:x}")

    def idle(self, cycles):
        self.add(f"idle {cycles:x}")

    def reset(self, cycles=4):
        self.add(f"reset {cycles:x}")

    def peek(self, what, **fields):
        self.add("peek")
        names = ("run active_copy swap_pending irq gap confirm idle interval burst "
                 "shadow_g_x shadow_g_z").split()

        def check(line, fields=fields):
            values = dict(zip(names, (int(v) for v in line.split()[1:])))
            wrong = {k: (values.get(k), v) for k, v in fields.items() if values.get(k) != v}
            return f"outputs (seen, expected) {wrong}" if wrong else None
        self.expect(check, what)

    def cfg(self, what, **fields):
        self.add("cfg")

        def check(line, fields=fields):
            values = dict(zip(CFG_FIELDS, (int(v) for v in line.split()[1:])))
            wrong = {k: (values.get(k), v) for k, v in fields.items() if values.get(k) != v}
            return f"configuration (seen, expected) {wrong}" if wrong else None
        self.expect(check, what)

    def pulses(self, swap_done, noise_swap, drain_req, what):
        self.add("pulses")
        self.expect(f"P {swap_done} {noise_swap} {drain_req}", what)

    # table port -------------------------------------------------------------
    def burst_write(self, id_, addr, beats, resp, size=3, burst=INCR, what=""):
        self.add(f"aw {id_:x} {addr:x} {len(beats) - 1:x} {size:x} {burst:x}")
        for data, strb in beats:
            self.add(f"d {data:x} {strb:x}")
        self.expect(f"BB {id_} {resp}", what or f"burst write {addr:#07x}")

    def burst_read(self, id_, addr, answers, size=3, burst=INCR, what=""):
        self.add(f"ar {id_:x} {addr:x} {len(answers) - 1:x} {size:x} {burst:x}")
        for beat, (data, resp) in enumerate(answers):
            last = int(beat == len(answers) - 1)
            self.expect(f"RB {id_} {data:016x} {resp} {last}",
                        f"{what or 'burst read'} {addr:#07x} beat {beat}")

    def text(self):
        return "\n".join(self.commands + ["end"]) + "\n"


@pytest.fixture(scope="module")
def binary():
    return vsim.build("tb_csr", SOURCES, BUILD_NAME)


def run(binary, name, script, ready_pct=70):
    """Run a script, compare the log line by line; return the failures and the owner log."""
    OUT.mkdir(parents=True, exist_ok=True)
    script_path = OUT / f"{name}.script"
    log_path = OUT / f"{name}.log"
    script_path.write_text(script.text())
    code, output = vsim.run(binary, [f"script={script_path}", f"log={log_path}",
                                     f"ready_pct={ready_pct}"])
    assert code == 0, output[-4000:]
    assert "Assertion failed" not in output, output[-4000:]
    lines = log_path.read_text().splitlines()
    assert lines and lines[-1].startswith("DONE"), "the testbench did not finish its script"
    lines = lines[:-1]
    failures = [f"testbench: {line}" for line in lines if line.startswith("ERROR")]
    lines = [line for line in lines if not line.startswith("ERROR")]
    index = 0
    for check, what in script.expected:
        if index >= len(lines):
            failures.append(f"{what}: no log line")
            continue
        line = lines[index]
        if isinstance(check, tuple):
            _, count, group_check = check
            error = group_check(lines[index:index + count])
            if error:
                failures.append(f"{what}: {error}")
            index += count
            continue
        index += 1
        if isinstance(check, str):
            if line != check:
                failures.append(f"{what}: got '{line}', expected '{check}'")
        else:
            error = check(line)
            if error:
                failures.append(f"{what}: {error} in '{line}'")
    if len(lines) > index:
        failures.append(f"{len(lines) - index} unexpected log lines")
    owner_log = (OUT / f"{name}.log.owner").read_text().splitlines()
    return failures, owner_log


# =============================================================================
# Models of the table port and the swap
# =============================================================================
class Tables:
    """Shadow and active copies, responses and CRC as section 9 defines them."""

    def __init__(self):
        self.mem = {}
        self.active = 0
        self.crc = b""
        self.faults = 0
        self.owner_writes = []
        self.swap_pending = False

    @staticmethod
    def mapped(addr):
        table = addr >> 15 & 7
        return table in TABLE_WORDS and (addr >> 3 & 0xFFF) < TABLE_WORDS[table]

    def physical(self, copy):
        return self.active if copy else 1 - self.active

    def write(self, addr, beats, size=3, burst=INCR):
        good_burst = burst == INCR and size == 3 and addr & 7 == 0
        worst = OKAY
        for beat, (data, strb) in enumerate(beats):
            beat_addr = (addr + 8 * beat) & 0xFFFFF
            copy, typ = beat_addr >> 19 & 1, beat_addr >> 18 & 1
            table, index = beat_addr >> 15 & 7, beat_addr >> 3 & 0xFFF
            if not good_burst:
                resp = SLVERR
            elif not self.mapped(beat_addr):
                resp = DECERR
            elif copy or self.swap_pending:
                resp = SLVERR
            else:
                resp = OKAY
            worst = max(worst, resp)
            if resp != OKAY:
                self.faults += 1
                continue
            key = (self.physical(copy), typ, table, index)
            self.mem[key] = merge(self.mem.get(key, 0), data, strb, lanes=8)
            owner = owner_of(table, typ)
            if owner != 3:
                self.owner_writes.append(
                    f"TW {owner} {key[0]} {typ} {table} {index} "
                    f"{data & strobe_mask(strb, 8):016x} {strb:02x}")
            self.crc += beat_addr.to_bytes(4, "little")
            self.crc += (data & strobe_mask(strb, 8)).to_bytes(8, "little")
        return worst

    def read(self, addr, length, size=3, burst=INCR):
        good_burst = burst == INCR and size == 3 and addr & 7 == 0
        answers = []
        for beat in range(length):
            beat_addr = (addr + 8 * beat) & 0xFFFFF
            if not good_burst:
                answers.append((0, SLVERR))
            elif not self.mapped(beat_addr):
                answers.append((0, DECERR))
            else:
                key = (self.physical(beat_addr >> 19 & 1), beat_addr >> 18 & 1,
                       beat_addr >> 15 & 7, beat_addr >> 3 & 0xFFF)
                answers.append((self.mem.get(key, 0), OKAY))
        return answers

    def crc_value(self):
        return zlib.crc32(self.crc) & 0xFFFFFFFF

    def swap_attempt(self, accepted):
        self.crc = b""
        if accepted:
            self.active = 1 - self.active


def table_write(script, tables, id_, addr, beats, size=3, burst=INCR, what=""):
    resp = tables.write(addr, beats, size, burst)
    script.burst_write(id_, addr, beats, resp, size, burst, what)


def table_read(script, tables, id_, addr, length, size=3, burst=INCR, what=""):
    script.burst_read(id_, addr, tables.read(addr, length, size, burst), size, burst, what)


def status_word(tables_valid=0, swap_pending=0, refused=0, refusal=0, drain=0, busy=0,
                ring=0, backlog=0, noise=0):
    return (tables_valid | swap_pending << 1 | refused << 2 | refusal << 3 | drain << 6
            | busy << 7 | ring << 8 | backlog << 16 | noise << 21)


GOOD_GEOMETRY = dict(n=144, m_x=72, m_z=72, g_x=4, g_z=4, k_x=12, k_z=12, w=12, c=6)


def stage_geometry(script, n, m_x, m_z, g_x, g_z, k_x, k_z, w, c, colw_x=0, colw_z=0):
    script.write(CODE_N, n)
    script.write(CODE_X, code_word(m_x, g_x, k_x, colw_x))
    script.write(CODE_Z, code_word(m_z, g_z, k_z, colw_z))
    script.write(CFG_WINDOW, w | c << 8)


# =============================================================================
# Register map
# =============================================================================
def test_reset_values_and_access(binary):
    script = Script()
    script.set("grant_mode", 0)
    script.reset()

    for addr, (access, reset, _) in REGISTERS.items():
        script.read(addr, reset, what=f"reset value {addr:#05x}")
    for addr in (0x001, 0x00A, 0x05C, 0x060, 0x0FC, 0x13C, 0x140, 0x144, 0x107, 0x200, 0xFFC):
        script.read(addr, 0, DECERR, what=f"unmapped read {addr:#05x}")
        script.write(addr, 0xFFFFFFFF, resp=DECERR, what=f"unmapped write {addr:#05x}")
    script.write(0x021, 0x7FF, resp=DECERR, what="unaligned write to CODE_N")
    script.read(CODE_N, 0, what="unaligned write changed nothing")
    script.read(CTRL, 0, what="unaligned CTRL writes changed nothing")
    script.cfg("active configuration out of reset", **CFG_RESET)
    script.peek("outputs out of reset", run=0, active_copy=0, swap_pending=0, irq=0, gap=8,
                confirm=3, idle=256, interval=384, burst=8, shadow_g_x=0, shadow_g_z=0)

    # every register written with all ones, in the three channel orders
    expected = {}
    for number, (addr, (access, reset, writable)) in enumerate(REGISTERS.items()):
        if access == "CTRL":
            continue
        script.write(addr, 0xFFFFFFFF, mode=number % 3, what=f"all ones {addr:#05x}")
        if access == "RW":
            expected[addr] = writable
        elif access in ("W1C", "CLEAR"):
            expected[addr] = 0
        else:
            expected[addr] = reset
    for addr, value in expected.items():
        script.read(addr, value, what=f"after all ones {addr:#05x}")
    script.cfg("staged registers wait for a swap", **CFG_RESET)
    script.peek("ingest and rate registers apply at once", gap=15, confirm=15, idle=0xFFFF,
                interval=0xFFFF, burst=15, shadow_g_x=0x3F, shadow_g_z=0x3F)

    # byte strobes
    script.write(CRC_EXPECT, 0)
    script.write(CRC_EXPECT, 0x12345678, strb=0b0101)
    script.read(CRC_EXPECT, 0x00340078, what="strobes 0101")
    script.write(CFG_ALGO, 0xFFFFFFFF, strb=0b0010)
    script.read(CFG_ALGO, merge(0x71F7, 0xFFFFFFFF, 0b0010) & 0x71F7, what="strobe 0010")
    script.write(CODE_N, 0x1234, strb=0)
    script.read(CODE_N, 0x7FF, what="no strobe writes nothing")

    # post-processing fields on their own
    script.write(CODE_X, code_word(0, 0, 0, colw=0xA))
    script.read(CODE_X, 0xA << COLW_SHIFT, what="CODE_X.COLW")
    script.write(CODE_Z, 0x5 << COLW_SHIFT, strb=0b0010)
    script.read(CODE_Z, merge(REGISTERS[CODE_Z][2], 0x5 << COLW_SHIFT, 0b0010)
                & REGISTERS[CODE_Z][2], what="CODE_Z.COLW through byte 1")
    script.write(CFG_ALGO, ALGO_OSD)
    script.read(CFG_ALGO, ALGO_OSD, what="CFG_ALGO.OSD")
    script.cfg("OSD and COLW are staged", **CFG_RESET)

    # a read and a write of one register in the same cycle see the old value
    script.read_write(CRC_EXPECT, 0x00340078, CRC_EXPECT, 0xAAAA5555)
    script.read(CRC_EXPECT, 0xAAAA5555, what="after the same-cycle write")

    # CTRL levels and pulses with no stream
    script.write(CTRL, ENABLE | FLUSH | CRC_CLEAR)
    script.read(CTRL, ENABLE | FLUSH, what="CTRL levels, CRC_CLEAR reads 0")
    script.write(CTRL, ENABLE | DRAIN)
    script.read(CTRL, ENABLE, what="DRAIN without a stream has no effect")
    script.pulses(0, 0, 0, "no drain request without a stream")
    script.peek("no stream without tables", run=0)

    # STATUS and ITER_LEN follow the units
    script.set("busy", 1)
    script.set("ring_level", 0x13)
    script.set("backlog", 0x0A)
    script.set("noise_pending", 1)
    script.set("drain_pending", 1)
    script.set("iter_x", 0x90)
    script.set("iter_z", 0x1234)
    script.read(STATUS, status_word(busy=1, ring=0x13, backlog=0x0A, noise=1),
                what="STATUS from the units, no drain pending without a stream")
    script.read(CTRL, ENABLE, what="CTRL.DRAIN reads 0 without a stream")
    script.read(ITER_LEN, 0x12340090, what="ITER_LEN")
    script.write(STATUS, 0xFFFFFFFF, what="STATUS write is ignored")
    script.read(STATUS, status_word(busy=1, ring=0x13, backlog=0x0A, noise=1),
                what="STATUS after a write")
    script.set("busy", 0)
    script.set("ring_level", 0)
    script.set("backlog", 0)
    script.set("noise_pending", 0)
    script.set("drain_pending", 0)

    # a second reset restores every register
    script.reset(3)
    for addr, (access, reset, _) in REGISTERS.items():
        if addr != ITER_LEN:
            script.read(addr, reset, what=f"second reset {addr:#05x}")
    script.peek("outputs after the second reset", gap=8, confirm=3, idle=256, interval=384,
                burst=8, shadow_g_x=0)

    failures, _ = run(binary, "registers", script)
    assert not failures, "\n".join(failures)


# =============================================================================
# Interrupt and counters
# =============================================================================
def test_interrupt_and_counters(binary):
    script = Script()
    script.reset()
    script.write(IRQ_ENABLE, IRQ_ALL)
    script.peek("no interrupt out of reset", irq=0)

    counts = [0] * 20
    script.event(FAULT["LATE"], 2)
    counts[3] += 2
    script.event(FAULT["CLIPPED"], 31)
    script.event(FAULT["CLIPPED"], 31)
    counts[0] += 62
    script.event(FAULT["CLAMPED"], 5)
    counts[9] += 5
    script.event(FAULT["UNCONVERGED"], 1)
    counts[12] += 1
    script.event(FAULT["FLUSHED"], 17)
    counts[14] += 17
    script.event(OSD_CORRECTED, 1)
    script.event(OSD_CORRECTED, 1)
    counts[18] += 2
    script.event(OSD_FAILED, 1)
    counts[19] += 1
    for event_class in COUNTED:
        script.read(COUNTER0 + 4 * event_class, counts[event_class],
                    what=f"counter {event_class}")
    irq = 1 << 0 | 1 << 3 | 1 << 9 | 1 << 12 | 1 << 14 | 1 << 18 | 1 << 19
    script.read(IRQ_STATUS, irq, what="IRQ_STATUS set by events")
    script.peek("interrupt raised", irq=1)

    # W1C
    script.write(IRQ_STATUS, 1 << 3)
    irq &= ~(1 << 3)
    script.read(IRQ_STATUS, irq, what="W1C one bit")
    script.write(IRQ_STATUS, 1 << 19)
    irq &= ~(1 << 19)
    script.read(IRQ_STATUS, irq, what="W1C of OSD_FAILED")
    script.write(IRQ_STATUS, IRQ_ALL)
    script.read(IRQ_STATUS, 0, what="W1C every bit")
    script.peek("interrupt cleared", irq=0)

    # set wins over a clear of the same cycle, an earlier event is cleared
    script.write_events(IRQ_STATUS, 1 << 5, 0xF, FAULT["MALFORMED"], 0, 1, 0)
    script.read(IRQ_STATUS, 1 << 5, what="event and W1C in one cycle")
    script.write_events(IRQ_STATUS, 1 << 6, 0xF, FAULT["CORRUPT_TAG"], 1, 0, 0)
    script.read(IRQ_STATUS, 1 << 5, what="event one cycle before W1C")
    script.write_events(IRQ_STATUS, 1 << 7, 0xF, FAULT["RESYNC"], 0, 0, 1)
    script.read(IRQ_STATUS, 1 << 5 | 1 << 7, what="event one cycle after W1C")
    counts[5] += 1
    counts[6] += 1
    counts[7] += 1
    script.write(IRQ_ENABLE, 1 << 6)
    script.peek("interrupt masked by IRQ_ENABLE", irq=0)
    script.write(IRQ_ENABLE, 1 << 7)
    script.peek("interrupt enabled bit set", irq=1)

    # a counter write clears, events of the same cycle are counted after it
    script.write_events(COUNTER0 + 4 * 4, 0, 0xF, FAULT["DUP_BEAT"], 3, 5, 7)
    counts[4] = 12
    script.read(COUNTER0 + 4 * 4, counts[4], what="counter clear with events around it")
    script.write_events(COUNTER0 + 4 * 8, 0xFFFFFFFF, 0x1, FAULT["OVERFLOW"], 0, 9, 0)
    counts[8] = 9
    script.read(COUNTER0 + 4 * 8, counts[8], what="counter clear whatever the data")
    script.write_events(COUNTER0 + 4 * 8, 0, 0, FAULT["OVERFLOW"], 2, 2, 2)
    counts[8] += 6
    script.read(COUNTER0 + 4 * 8, counts[8], what="write with no strobe keeps the count")
    script.write_events(COUNTER0 + 4 * OSD_CORRECTED, 0, 0x8, OSD_CORRECTED, 1, 1, 1)
    counts[18] = 2
    script.read(COUNTER0 + 4 * OSD_CORRECTED, counts[18],
                what="OSD_CORRECTED clear with events around it")
    script.write_events(IRQ_STATUS, 1 << 19, 0xF, OSD_FAILED, 0, 1, 0)
    counts[19] += 1
    script.read(IRQ_STATUS, 1 << 4 | 1 << 5 | 1 << 7 | 1 << 8 | 1 << 18 | 1 << 19,
                what="OSD_FAILED event and W1C in one cycle")
    script.write(IRQ_STATUS, 1 << 18 | 1 << 19)
    script.write(COUNTER0 + 4 * 0, 0)
    counts[0] = 0
    for event_class in COUNTED:
        script.read(COUNTER0 + 4 * event_class, counts[event_class],
                    what=f"counter {event_class} after clears")

    # saturation, the counter is preloaded because 2^32 events cannot be simulated
    script.add(f"preload 1 {0xFFFFFFF0:x}")
    script.event(FAULT["LEAK"], 31)
    script.read(COUNTER0 + 4, 0xFFFFFFFF, what="counter saturates")
    script.event(FAULT["LEAK"], 1)
    script.read(COUNTER0 + 4, 0xFFFFFFFF, what="counter stays saturated")
    script.write(COUNTER0 + 4, 0)
    script.read(COUNTER0 + 4, 0, what="saturated counter cleared")

    # WINDOWS, ROUNDS, LATENCY_MAX and the other interrupt bits
    script.write(IRQ_STATUS, IRQ_ALL)
    for _ in range(3):
        script.pulse("record_done")
    for _ in range(2):
        script.pulse("rounds")
    script.read(WINDOWS, 3, what="WINDOWS")
    script.read(ROUNDS, 2, what="ROUNDS")
    script.pulse("latency", 100)
    script.pulse("latency", 50)
    script.read(LATENCY_MAX, 100, what="LATENCY_MAX keeps the largest")
    script.pulse("latency", 300)
    script.read(LATENCY_MAX, 300, what="LATENCY_MAX grows")
    script.write(LATENCY_MAX, 0)
    script.read(LATENCY_MAX, 0, what="LATENCY_MAX cleared")
    script.write_events(LATENCY_MAX, 0, 0xF, EVENT_LATENCY, 500, 40, 30)
    script.read(LATENCY_MAX, 40, what="LATENCY_MAX clear with latencies around it")
    script.pulse("drain_done")
    script.read(IRQ_STATUS, 1 << IRQ_WINDOW | 1 << IRQ_DRAIN, what="WINDOW and DRAIN bits")

    failures, _ = run(binary, "counters", script)
    assert not failures, "\n".join(failures)


# =============================================================================
# Table port
# =============================================================================
def random_beats(rng, count, full=False):
    return [(rng.getrandbits(64), 0xFF if full else rng.choice((0xFF, 0x0F, 0xF0, 0x81, 0x3C)))
            for _ in range(count)]


def test_table_port(binary):
    rng = random.Random(7)
    script = Script()
    tables = Tables()
    script.reset()

    # one burst into every table of both types, shadow copy
    for table in (TAB_ROW, TAB_CMAP, TAB_GROUP, TAB_LAYER, TAB_NOISE, TAB_COL):
        for typ in (0, 1):
            index = rng.randrange(TABLE_WORDS[table] - 8)
            table_write(script, tables, rng.randrange(16), table_address(0, typ, table, index),
                        random_beats(rng, rng.randrange(1, 9)))
    table_write(script, tables, 1, table_address(0, 0, TAB_MASK, 40), random_beats(rng, 4, True))
    # mask RAM contents are not reset, so mask words are written whole
    table_write(script, tables, 2, table_address(0, 1, TAB_MASK, 1100), random_beats(rng, 3, True))

    # a burst running past the end of a table: DECERR, the mapped beats written
    table_write(script, tables, 3, table_address(0, 1, TAB_ROW, TABLE_WORDS[TAB_ROW] - 2),
                random_beats(rng, 4), what="burst past the end of the row table")
    table_write(script, tables, 4, table_address(0, 0, TAB_COL, TABLE_WORDS[TAB_COL] - 1),
                random_beats(rng, 3), what="burst past the end of the column table")
    table_write(script, tables, 5, table_address(0, 1, 7, 3), random_beats(rng, 1),
                what="table 7")
    table_write(script, tables, 6, table_address(0, 0, TAB_NOISE, TABLE_WORDS[TAB_NOISE]),
                random_beats(rng, 1), what="noise index at the size")

    # active copy and bad bursts: SLVERR, nothing written
    table_write(script, tables, 7, table_address(1, 0, TAB_GROUP, 2), random_beats(rng, 2),
                what="active copy write")
    table_write(script, tables, 8, table_address(0, 0, TAB_GROUP, 2), random_beats(rng, 2),
                burst=FIXED, what="FIXED burst")
    table_write(script, tables, 9, table_address(0, 0, TAB_GROUP, 2), random_beats(rng, 4),
                burst=WRAP, what="WRAP burst")
    table_write(script, tables, 10, table_address(0, 0, TAB_GROUP, 2), random_beats(rng, 2),
                size=2, what="32-bit beats")
    table_write(script, tables, 11, table_address(0, 0, TAB_GROUP, 2, byte=4),
                random_beats(rng, 1), what="unaligned start")
    table_write(script, tables, 12, table_address(0, 0, 7, 0), random_beats(rng, 2),
                burst=FIXED, what="bad burst to an unmapped table")

    # a long burst with random strobes
    table_write(script, tables, 13, table_address(0, 0, TAB_ROW, 1000), random_beats(rng, 256),
                what="256-beat burst")

    # CRC and TABLE_WRITE
    script.read(CRC_VALUE, tables.crc_value(), what="CRC of the shadow writes")
    script.read(COUNTER0 + 4 * FAULT["TABLE_WRITE"], tables.faults, what="TABLE_WRITE count")
    script.read(IRQ_STATUS, 1 << FAULT["TABLE_WRITE"], what="TABLE_WRITE interrupt bit")

    # read back every written word from the shadow copy, and the untouched active copy
    for (phys, typ, table, index) in sorted(tables.mem):
        if table == TAB_MASK:
            continue
        table_read(script, tables, rng.randrange(16), table_address(0, typ, table, index), 1)
    table_read(script, tables, 1, table_address(0, 0, TAB_ROW, 1000), 256, what="long read")
    table_read(script, tables, 2, table_address(0, 0, TAB_MASK, 40), 4, what="mask read")
    table_read(script, tables, 3, table_address(0, 1, TAB_MASK, 1100), 3, what="mask read")
    table_read(script, tables, 4, table_address(1, 0, TAB_NOISE, 0), 4, what="active copy read")
    table_read(script, tables, 5, table_address(0, 1, TAB_ROW, TABLE_WORDS[TAB_ROW] - 3), 5,
               what="read past the end")
    table_read(script, tables, 6, table_address(0, 0, 7, 0), 3, what="unmapped read")
    table_read(script, tables, 12, table_address(0, 1, TAB_COL, TABLE_WORDS[TAB_COL] - 2), 3,
               what="column table read past the end")
    table_read(script, tables, 7, table_address(0, 0, TAB_GROUP, 0), 3, burst=FIXED,
               what="FIXED read")
    table_read(script, tables, 8, table_address(0, 0, TAB_GROUP, 0), 2, size=2,
               what="32-bit read")
    table_read(script, tables, 9, table_address(0, 0, TAB_NOISE, 2, byte=2), 2,
               what="unaligned read")
    table_read(script, tables, 10, table_address(0, 1, TAB_CMAP, 0), 2, what="mixed owners 1")
    table_read(script, tables, 11, table_address(0, 1, TAB_NOISE, 0), 2, what="mixed owners 2")

    # a write burst and a read burst of other words in flight together
    script.add("awr")
    beats = random_beats(rng, 16)
    read_addr = table_address(0, 0, TAB_ROW, 1100)
    answers = tables.read(read_addr, 32)
    write_addr = table_address(0, 1, TAB_LAYER, 20)
    resp = tables.write(write_addr, beats)
    script.add(f"aw e {write_addr:x} {len(beats) - 1:x} 3 1")
    for data, strb in beats:
        script.add(f"d {data:x} {strb:x}")
    script.add(f"ar f {read_addr:x} {len(answers) - 1:x} 3 1")
    script.expect_together([f"BB 14 {resp}"] + [
        f"RB 15 {data:016x} {rresp} {int(beat == len(answers) - 1)}"
        for beat, (data, rresp) in enumerate(answers)], "concurrent write and read")
    table_read(script, tables, 0, write_addr, 16, what="after the concurrent write")
    script.read(CRC_VALUE, tables.crc_value(), what="CRC after the concurrent write")

    script.write(CTRL, CRC_CLEAR)
    tables.crc = b""
    script.read(CRC_VALUE, 0, what="CRC_CLEAR")
    table_write(script, tables, 1, table_address(0, 0, TAB_NOISE, 7), random_beats(rng, 3))
    script.read(CRC_VALUE, tables.crc_value(), what="CRC after CRC_CLEAR")

    failures, owner_log = run(binary, "tables", script, ready_pct=60)
    if owner_log != tables.owner_writes:
        failures.append(f"owner writes differ: {len(owner_log)} seen, "
                        f"{len(tables.owner_writes)} expected")
        for seen, expected in zip(owner_log, tables.owner_writes):
            if seen != expected:
                failures.append(f"  first difference: got '{seen}', expected '{expected}'")
                break
    assert not failures, "\n".join(failures)


# =============================================================================
# Swap
# =============================================================================
def swap_refused(script, tables, reason, crc_counter, refuse_counter, what):
    """Request a swap that must be refused with reason; return the new counter values."""
    script.write(CTRL, SWAP)
    script.idle(8)
    tables.swap_attempt(False)
    crc_counter += reason == 1
    refuse_counter += 1
    script.read(STATUS, status_word(tables_valid=int(tables.valid), refused=1, refusal=reason),
                what=f"{what}: STATUS")
    script.read(COUNTER0 + 4 * FAULT["CRC"], crc_counter, what=f"{what}: CRC counter")
    script.read(COUNTER0 + 4 * FAULT["SWAP_REFUSE"], refuse_counter,
                what=f"{what}: SWAP_REFUSE counter")
    script.read(CRC_VALUE, 0, what=f"{what}: CRC restarted")
    script.pulses(1, 0, 0, f"{what}: swap done pulse, no noise swap")
    return crc_counter, refuse_counter


def test_swap(binary):
    rng = random.Random(11)
    script = Script()
    tables = Tables()
    tables.valid = False
    script.reset()
    script.set("grant_mode", 1)
    script.set("noise_delay", 60)

    # an accepted swap
    beats = random_beats(rng, 4)
    table_write(script, tables, 1, table_address(0, 0, TAB_GROUP, 0), beats)
    table_write(script, tables, 2, table_address(0, 1, TAB_NOISE, 8), random_beats(rng, 2))
    stage_geometry(script, **GOOD_GEOMETRY, colw_x=COLW_LIMIT, colw_z=3)
    script.write(CFG_ALGO, 1 | 1 << 1 | ALGO_OSD | 9 << 4 | 5 << 12)
    script.write(CFG_ITER, 40 | 3 << 8 | 6 << 16)
    script.write(CFG_LATENCY, 3000)
    script.write(CFG_BUDGET, 100 | 200 << 16)
    script.write(CFG_COST, 150 | 300 << 16)
    script.write(CRC_EXPECT, tables.crc_value())
    script.write(IRQ_ENABLE, 1 << IRQ_SWAP_DONE)
    script.write(CTRL, SWAP)
    script.idle(6)
    tables.swap_attempt(True)
    tables.valid = True
    script.read(STATUS, status_word(tables_valid=1, swap_pending=1),
                what="accepted, waiting for the noise swap")
    tables.swap_pending = True
    table_write(script, tables, 3, table_address(0, 0, TAB_GROUP, 4), [(1, 0xFF)],
                what="shadow write before the noise swap completes")
    tables.swap_pending = False
    script.peek("copy flipped", active_copy=1, swap_pending=0, run=0, irq=0)
    script.idle(80)
    script.read(STATUS, status_word(tables_valid=1), what="swap complete")
    script.read(IRQ_STATUS, 1 << IRQ_SWAP_DONE | 1 << FAULT["TABLE_WRITE"],
                what="SWAP_DONE and TABLE_WRITE bits")
    script.peek("SWAP_DONE interrupt", irq=1)
    script.read(CRC_VALUE, 0, what="CRC restarted by the swap")
    script.pulses(1, 1, 0, "swap done and noise swap pulses")
    script.cfg("latched configuration", n=144, m_x=72, m_z=72, k_x=12, k_z=12, g_x=4, g_z=4,
               w=12, c=6, sp=1, flooding=1, osd=1, alpha=9, beta=5, cap=40, restarts=3, osc=6,
               bound=3000, step=100, iter=150, zero=300, tail=200)

    # both copies read back: the new active copy holds the writes made before the swap
    table_read(script, tables, 4, table_address(1, 0, TAB_GROUP, 0), 4, what="active copy")
    table_read(script, tables, 5, table_address(0, 0, TAB_GROUP, 0), 4, what="shadow copy")
    table_read(script, tables, 6, table_address(1, 1, TAB_NOISE, 8), 2, what="active noise")
    table_write(script, tables, 7, table_address(0, 0, TAB_GROUP, 1), random_beats(rng, 1),
                what="shadow write after the swap")
    table_read(script, tables, 8, table_address(0, 0, TAB_GROUP, 0), 4, what="shadow copy")
    table_read(script, tables, 9, table_address(1, 0, TAB_GROUP, 0), 4, what="active copy")

    # run follows ENABLE, FLUSH and TABLES_VALID
    script.write(CTRL, ENABLE)
    script.peek("stream runs", run=1)
    script.write(CTRL, DRAIN)
    script.pulses(0, 0, 0, "drain in the write that stops the stream")
    script.write(CTRL, ENABLE)
    script.write(CTRL, ENABLE | FLUSH)
    script.peek("flush stops the stream", run=0)

    # drain requests
    script.write(CTRL, ENABLE | FLUSH | DRAIN)
    script.pulses(0, 0, 0, "drain during a flush has no effect")
    script.write(CTRL, ENABLE)
    script.write(CTRL, ENABLE | DRAIN)
    script.read(CTRL, ENABLE | DRAIN, what="drain pending")
    script.write(CTRL, ENABLE | DRAIN)
    script.pulses(0, 0, 1, "one drain request, the second one ignored")
    script.pulse("drain_done")
    script.read(CTRL, ENABLE, what="drain complete")
    script.write(CTRL, ENABLE | DRAIN)
    script.write(CTRL, ENABLE | FLUSH)
    script.read(CTRL, ENABLE | FLUSH, what="flush cancels the drain")
    script.pulses(0, 0, 1, "drain request before the flush")
    script.write(CTRL, ENABLE)

    # the swap waits for the grant, shadow writes get SLVERR meanwhile
    script.set("grant_mode", 0)
    script.set("grant", 0)
    script.write(CRC_EXPECT, tables.crc_value())
    script.write(CTRL, ENABLE | SWAP)
    script.idle(20)
    script.read(STATUS, status_word(tables_valid=1, swap_pending=1), what="swap waits for grant")
    script.peek("swap pending to the window", swap_pending=1, active_copy=1)
    tables.swap_pending = True
    table_write(script, tables, 10, table_address(0, 1, TAB_CMAP, 3), random_beats(rng, 2),
                what="shadow write while a swap waits")
    tables.swap_pending = False
    script.pulses(0, 0, 0, "nothing before the grant")
    script.set("noise_delay", -1)
    script.set("grant", 1)
    script.idle(6)
    script.set("grant", 0)
    tables.swap_attempt(True)
    script.peek("copy flipped back", active_copy=0, swap_pending=0)
    script.read(STATUS, status_word(tables_valid=1, swap_pending=1),
                what="pending until the noise swap is done")
    tables.swap_pending = True
    table_write(script, tables, 11, table_address(0, 0, TAB_NOISE, 1), random_beats(rng, 1),
                what="shadow write before the noise swap is done")
    tables.swap_pending = False
    script.pulse("noise_done")
    script.read(STATUS, status_word(tables_valid=1), what="noise swap done")
    table_write(script, tables, 12, table_address(0, 0, TAB_NOISE, 1), random_beats(rng, 1),
                what="shadow write after the noise swap")
    script.read(COUNTER0 + 4 * FAULT["TABLE_WRITE"], tables.faults, what="TABLE_WRITE count")
    script.pulses(1, 1, 0, "second swap")
    script.set("grant_mode", 1)
    script.set("noise_delay", 2)

    # refusals, each reason, CRC checked first
    crc_count = refuse_count = 0
    script.write(CTRL, CRC_CLEAR | ENABLE)
    tables.crc = b""
    script.write(CRC_EXPECT, 0x1234)
    crc_count, refuse_count = swap_refused(script, tables, 1, crc_count, refuse_count,
                                           "CRC mismatch")
    script.write(CODE_N, 0)
    crc_count, refuse_count = swap_refused(script, tables, 1, crc_count, refuse_count,
                                           "CRC mismatch before bad geometry")
    script.write(CRC_EXPECT, 0)
    bad_geometry = [
        ("N = 0", dict(n=0)), ("N above N_MAX", dict(n=N_MAX + 1)),
        ("M_X above M_MAX", dict(m_x=M_MAX + 1)), ("M_Z above M_MAX", dict(m_z=M_MAX + 1)),
        ("K_X above K_MAX", dict(k_x=K_MAX + 1)), ("K_Z above K_MAX", dict(k_z=K_MAX + 1)),
        ("G_X = 0", dict(g_x=0)), ("G_Z above G_MAX", dict(g_z=G_MAX + 1)),
        ("G_Z = 0", dict(g_z=0)), ("G_X above G_MAX", dict(g_x=G_MAX + 1)),
        ("W = 1", dict(w=1, c=0)), ("W above W_MAX", dict(w=W_MAX + 1)),
        ("C = 0", dict(c=0)), ("C = W", dict(c=12)), ("C above W", dict(w=4, c=5)),
    ]
    for what, change in bad_geometry:
        stage_geometry(script, **{**GOOD_GEOMETRY, **change})
        crc_count, refuse_count = swap_refused(script, tables, 2, crc_count, refuse_count, what)
    stage_geometry(script, **GOOD_GEOMETRY)
    for what, name, value in (("X group table invalid", "ok_x", 0),
                              ("Z group table invalid", "ok_z", 0),
                              ("X slots too many", "slots_x", MSG_WORDS // 12 + 1),
                              ("Z slots too many", "slots_z", MSG_WORDS // 12 + 1)):
        script.set(name, value)
        crc_count, refuse_count = swap_refused(script, tables, 2, crc_count, refuse_count, what)
        script.set(name, 1 if name.startswith("ok") else MSG_WORDS // 12)

    # OSD staged on with a column weight beyond the column table, lower reasons first
    for what, change in (("X column weight 9", dict(colw_x=COLW_LIMIT + 1)),
                         ("Z column weight 15", dict(colw_z=15)),
                         ("both column weights 9", dict(colw_x=9, colw_z=9))):
        stage_geometry(script, **{**GOOD_GEOMETRY, **change})
        crc_count, refuse_count = swap_refused(script, tables, REFUSAL_COLUMN, crc_count,
                                               refuse_count, what)
    for what, reason, change in (("column weight and N changed", 3, dict(colw_x=9, n=145)),
                                 ("column weight and C = 0", 2, dict(colw_z=12, c=0))):
        stage_geometry(script, **{**GOOD_GEOMETRY, **change})
        crc_count, refuse_count = swap_refused(script, tables, reason, crc_count, refuse_count,
                                               what)
    stage_geometry(script, **GOOD_GEOMETRY, colw_x=15)
    script.write(CRC_EXPECT, 0x1234)
    crc_count, refuse_count = swap_refused(script, tables, 1, crc_count, refuse_count,
                                           "column weight and CRC mismatch")
    script.write(CRC_EXPECT, 0)
    for what, change in (("N changed", dict(n=145)), ("M_X changed", dict(m_x=70)),
                         ("M_Z changed", dict(m_z=71)), ("K_X changed", dict(k_x=10)),
                         ("K_Z changed", dict(k_z=11))):
        stage_geometry(script, **{**GOOD_GEOMETRY, **change})
        crc_count, refuse_count = swap_refused(script, tables, 3, crc_count, refuse_count, what)
    script.read(IRQ_STATUS, 1 << IRQ_SWAP_DONE | 1 << IRQ_DRAIN | 1 << FAULT["TABLE_WRITE"]
                | 1 << FAULT["CRC"] | 1 << FAULT["SWAP_REFUSE"], what="refusal interrupt bits")
    script.cfg("configuration kept after refusals", n=144, k_x=12, w=12, c=6)
    script.peek("copy kept after refusals", active_copy=0)

    # the same change is accepted during a flush, which clears SWAP_REFUSED, and the
    # column weight is not checked with OSD off
    script.write(CFG_ALGO, 1 | 1 << 1 | 9 << 4 | 5 << 12)
    script.write(CODE_X, code_word(72, 4, 12, colw=15))
    script.write(CTRL, ENABLE | FLUSH)
    script.write(CTRL, ENABLE | FLUSH | SWAP)
    tables.swap_attempt(True)
    script.idle(10)
    script.read(STATUS, status_word(tables_valid=1, refusal=3),
                what="accepted during a flush, REFUSAL kept")
    script.cfg("N changed during a flush", n=144, k_z=11, osd=0)
    script.peek("copy flipped", active_copy=1)

    failures, owner_log = run(binary, "swap", script, ready_pct=80)
    if owner_log != tables.owner_writes:
        failures.append(f"owner writes differ: {owner_log} != {tables.owner_writes}")
    assert not failures, "\n".join(failures)


def test_table_request_across_swap(binary):
    """A request waiting at its owner stays unchanged while a swap is performed.

    Section 9.3 leaves free which copy a read beat waiting across the swap
    returns. The beats offered after the swap read the new copies, and a write
    that waits makes the swap wait, so it lands in the copy that becomes active.
    """
    rng = random.Random(23)
    script = Script()
    tables = Tables()
    script.reset()
    script.set("grant_mode", 1)
    script.set("noise_delay", 2)
    addresses = [table_address(0, 0, TAB_GROUP, 0), table_address(0, 1, TAB_CMAP, 2),
                 table_address(0, 1, TAB_NOISE, 5)]

    def fill_shadow():
        for id_, addr in enumerate(addresses):
            table_write(script, tables, id_, addr, random_beats(rng, 4, full=True))

    def swap():
        script.write(CRC_EXPECT, tables.crc_value())
        script.write(CTRL, SWAP)
        tables.swap_attempt(True)

    fill_shadow()
    stage_geometry(script, **GOOD_GEOMETRY)
    swap()
    script.idle(10)
    fill_shadow()

    for copy in (1, 0):
        for addr in addresses:
            addr |= copy << 19
            script.write(CRC_EXPECT, tables.crc_value())
            script.set("ready_hold", 40)
            script.background()
            script.add(f"ar 3 {addr:x} 3 3 {INCR:x}")
            script.idle(3)
            before = tables.read(addr, 4)
            script.write(CTRL, SWAP, what="swap while a table read waits")
            tables.swap_attempt(True)
            after = tables.read(addr, 4)
            script.join()
            for beat in range(4):
                allowed = {f"RB 3 {data:016x} {resp} {int(beat == 3)}"
                           for data, resp in ([before[0], after[0]] if beat == 0
                                              else [after[beat]])}

                def check(line, allowed=allowed):
                    return None if line in allowed else f"expected one of {sorted(allowed)}"
                script.expect(check, f"copy {copy} read {addr:#07x} beat {beat} across a swap")
            script.idle(10)
            script.read(STATUS, status_word(tables_valid=1), what="swap complete")

    # a shadow write waiting at its owner holds the swap back until it is taken
    for id_, addr in enumerate(addresses):
        beats = random_beats(rng, 2, full=True)
        script.set("ready_hold", 80)
        script.background()
        script.add(f"aw {id_:x} {addr:x} 1 3 {INCR:x}")
        for data, strb in beats:
            script.add(f"d {data:x} {strb:x}")
        script.idle(24)
        resp = tables.write(addr, beats)
        swap()
        script.join()
        script.expect(f"BB {id_} {resp}", f"shadow write {addr:#07x} waiting across a swap")
        script.idle(10)
        table_read(script, tables, 4, addr | 1 << 19, 2, what="the waiting write is active")

    failures, owner_log = run(binary, "swap_wait", script)
    if owner_log != tables.owner_writes:
        failures.append(f"owner writes differ: {owner_log} != {tables.owner_writes}")
    assert not failures, "\n".join(failures)


# =============================================================================
# Commit records
# =============================================================================
def parity(values):
    bits = np.unpackbits(np.asarray(values, dtype=">u8").view(np.uint8))
    return int(bits.sum() & 1)


def words_of(bits, count):
    """Pack a 0/1 array into 64-bit words, bit i of word w is element 64w+i."""
    padded = np.zeros(count * 64, dtype=np.uint8)
    padded[:len(bits)] = bits
    return [int(sum(int(padded[64 * w + i]) << i for i in range(64))) for w in range(count)]


class CommitModel:
    """Record of section 7 for a code of n qubits, m checks and k masks per type."""

    def __init__(self, n, m, k, rng):
        self.n, self.m, self.k = n, m, k
        self.nx = -(-n // 64)
        self.mw = [-(-m[0] // 64), -(-m[1] // 64)]
        self.rng = rng
        self.frame = [np.zeros(n, dtype=np.uint8), np.zeros(n, dtype=np.uint8)]
        self.masks = None

    def new_masks(self):
        self.masks = [self.rng_bits((self.k[t], self.nx * 64)) for t in (0, 1)]
        return self.masks

    def rng_bits(self, shape):
        return np.array([[self.rng.getrandbits(1) for _ in range(shape[1])]
                         for _ in range(shape[0])], dtype=np.uint8)

    def window(self, committed):
        """Random readout words; return (words, expected record beats)."""
        words = []
        net = [np.zeros(self.n, dtype=np.uint8), np.zeros(self.n, dtype=np.uint8)]
        for typ in (0, 1):
            for round_ in range(committed):
                raw = [self.rng.getrandbits(64) for _ in range(self.nx)]
                for index, value in enumerate(raw):
                    words.append((typ, 0, round_, index, value))
                bits = np.array([raw[q // 64] >> (q % 64) & 1 for q in range(self.n)],
                                dtype=np.uint8)
                net[typ] ^= bits
        boundary = []
        for typ in (0, 1):
            raw = [self.rng.getrandbits(64) for _ in range(self.mw[typ])]
            for index, value in enumerate(raw):
                words.append((typ, 1, committed - 1, index, value))
            bits = np.array([raw[j // 64] >> (j % 64) & 1 for j in range(self.m[typ])],
                            dtype=np.uint8)
            boundary.append(words_of(bits, self.mw[typ]))
        self.rng.shuffle(words)
        flips, frame_bits = [], []
        for typ in (0, 1):
            self.frame[typ] ^= net[typ]
            flips.append(sum(int((net[typ] & self.masks[typ][k][:self.n]).sum() & 1) << k
                             for k in range(self.k[typ])))
            frame_bits.append(sum(int((self.frame[typ] & self.masks[typ][k][:self.n]).sum() & 1)
                                  << k for k in range(self.k[typ])))
        beats = (words_of(net[0], self.nx) + words_of(net[1], self.nx) + boundary[0]
                 + boundary[1] + flips + frame_bits)
        return words, beats

    def flush(self):
        self.frame = [np.zeros(self.n, dtype=np.uint8), np.zeros(self.n, dtype=np.uint8)]


NO_OSD = dict(satisfied=0, corrected=0, failed=0, reason=0)


def osd_field(result):
    """OSD result of one engine as the testbench packs it: satisfied, corrected, failed, reason."""
    return (result["satisfied"] << 4 | result["corrected"] << 3 | result["failed"] << 2
            | result["reason"])


def header_beats(window, tag, committed, length, final, erased, iters, restarts, conv, budget,
                 osd=(NO_OSD, NO_OSD)):
    beat0 = window | tag << 32 | committed << 48 | length << 52 | final << 56
    beat1 = (iters[0] | iters[1] << 8 | restarts[0] << 16 | restarts[1] << 20 | erased << 24
             | conv[0] << 28 | conv[1] << 29 | (1 - conv[0]) << 30 | (1 - conv[1]) << 31
             | budget[0] << 32 | budget[1] << 33)
    for typ in (0, 1):
        beat1 |= (osd[typ]["corrected"] << (34 + typ) | osd[typ]["failed"] << (36 + typ)
                  | osd[typ]["reason"] << (38 + 2 * typ) | osd[typ]["satisfied"] << (42 + typ))
    return [beat0, beat1]


def write_masks(script, tables, model, masks):
    for typ in (0, 1):
        for k in range(model.k[typ]):
            words = words_of(masks[typ][k], model.nx)
            table_write(script, tables, k % 16, table_address(0, typ, TAB_MASK, k * NXW),
                        [(word, 0xFF) for word in words])


def commit_window(script, model, number, committed, conv=(1, 1), budget=(0, 0), offset=50,
                  middle=None, after=None, osd=(NO_OSD, NO_OSD), access=None):
    """One window through tol_commit.

    middle() adds commands halfway through its words, after() adds commands
    after its last word, while tol_commit computes the logical flips.
    access = (gap, write, addr, data, expected line, what) makes a register
    access handshaken gap cycles after the record's last beat.
    """
    words, beats = model.window(committed)
    tag = 0x100 + number
    script.add(f"hdr {number:x} {tag:x} {committed:x} {committed + 3:x} 0 1 {offset:x} "
               f"{10 + number:x} {20 + number:x} 1 2 {conv[0]:x} {conv[1]:x} "
               f"{budget[0]:x} {budget[1]:x} {osd_field(osd[0]):x} {osd_field(osd[1]):x}")
    start = {}

    def capture_start(line, start=start):
        start["stamp"] = int(line.split()[1])
        return None
    script.expect(capture_start, f"window {number} header")
    for number_, (typ, meas, round_, index, value) in enumerate(words):
        if middle and number_ == len(words) // 2:
            middle()
        script.add(f"word {typ:x} {meas:x} {round_:x} {index:x} {value:x}")
    if after:
        after()
    if access:
        gap, write, addr, data, _, _ = access
        script.add(f"recx {gap:x} {int(write):x} {addr:x} {data:x} f")
    else:
        script.add("rec")
    expected = header_beats(number, tag, committed, committed + 3, 0, 1,
                            (10 + number, 20 + number), (1, 2), conv, budget, osd) + beats
    last = {}
    for beat, value in enumerate(expected):
        final = int(beat == len(expected) - 1)

        def check(line, value=value, final=final, last=last):
            _, data, tlast, cycle = line.split()
            last["cycle"] = int(cycle)
            if int(data, 16) != value or int(tlast) != final:
                return f"beat {int(data, 16):016x} {tlast}, expected {value:016x} {final}"
            return None
        script.expect(check, f"window {number} beat {beat}")
    if access:
        script.expect(access[4], access[5])

    def check_latency(line, start=start, last=last):
        _, latency, stamp = line.split()
        expected_latency = last["cycle"] - start["stamp"]
        if int(latency) != expected_latency or int(stamp) != last["cycle"]:
            return f"latency {latency} stamp {stamp}, expected {expected_latency} {last['cycle']}"
        return None
    script.expect(check_latency, f"window {number} latency")


def test_commit_record(binary):
    rng = random.Random(5)
    script = Script()
    tables = Tables()
    script.reset()
    script.set("grant_mode", 1)
    script.set("noise_delay", 1)

    model = CommitModel(n=144, m=(72, 60), k=(12, 7), rng=rng)
    write_masks(script, tables, model, model.new_masks())
    stage_geometry(script, n=144, m_x=72, m_z=60, g_x=4, g_z=4, k_x=12, k_z=7, w=12, c=6)
    script.write(CRC_EXPECT, tables.crc_value())
    script.write(CTRL, SWAP)
    tables.swap_attempt(True)
    script.idle(10)
    script.read(STATUS, status_word(tables_valid=1), what="mask tables active")
    script.write(CTRL, ENABLE)

    commit_window(script, model, 0, committed=6)
    commit_window(script, model, 1, committed=3, conv=(0, 1), budget=(1, 0),
                  osd=(dict(NO_OSD, corrected=1), dict(NO_OSD, satisfied=1)))
    commit_window(script, model, 2, committed=1, conv=(1, 0),
                  osd=(NO_OSD, dict(NO_OSD, failed=1, reason=3)))
    commit_window(script, model, 3, committed=2, conv=(0, 0),
                  osd=(dict(NO_OSD, failed=1, reason=1), dict(NO_OSD, corrected=1)))
    commit_window(script, model, 4, committed=2, conv=(0, 1),
                  osd=(dict(NO_OSD, failed=1, reason=2), NO_OSD))
    script.read(WINDOWS, 5, what="WINDOWS from the records")
    script.read(COUNTER0 + 4 * FAULT["UNCONVERGED"], 4, what="UNCONVERGED from the records")
    script.read(COUNTER0 + 4 * OSD_CORRECTED, 2, what="OSD_CORRECTED from the records")
    script.read(COUNTER0 + 4 * OSD_FAILED, 3, what="OSD_FAILED from the records")
    script.read_any(IRQ_STATUS, lambda line: None if int(line.split()[1], 16) >> 18 == 3
                    else "OSD_CORRECTED and OSD_FAILED bits")
    script.read_any(LATENCY_MAX, lambda line: None if line.split()[2] == "0" else "response")

    # new masks with the same N, M and K: the logical frame uses them at once
    write_masks(script, tables, model, model.new_masks())
    script.write(CRC_EXPECT, tables.crc_value())
    script.write(CTRL, ENABLE | SWAP)
    tables.swap_attempt(True)
    script.idle(10)
    script.read(STATUS, status_word(tables_valid=1), what="new masks active")
    commit_window(script, model, 5, committed=6)

    # a flush clears the frame
    script.write(CTRL, ENABLE | FLUSH)
    script.write(CTRL, ENABLE)
    model.flush()
    commit_window(script, model, 0, committed=2)

    # A swap while tol_commit still collects a window: the window keeps the masks
    # it started with and the shadow stays locked until its record is computed.
    script.write(CTRL, ENABLE | FLUSH)
    script.write(CTRL, ENABLE)
    model.flush()
    old_masks = model.masks
    new_masks = model.new_masks()
    model.masks = old_masks
    write_masks(script, tables, model, new_masks)
    script.write(CRC_EXPECT, tables.crc_value())

    def swap_in_the_middle():
        script.write(CTRL, ENABLE | SWAP)
        tables.swap_attempt(True)
        script.idle(10)
        script.read(STATUS, status_word(tables_valid=1, swap_pending=1),
                    what="shadow locked while tol_commit reads the outgoing masks")
        tables.swap_pending = True
        table_write(script, tables, 5, table_address(0, 0, TAB_MASK, 0), [(1, 0xFF)],
                    what="mask write while tol_commit reads the outgoing masks")
        tables.swap_pending = False
        script.read(COUNTER0 + 4 * FAULT["TABLE_WRITE"], tables.faults,
                    what="TABLE_WRITE of the locked shadow")

    commit_window(script, model, 1, committed=4, middle=swap_in_the_middle)
    model.masks = new_masks
    script.idle(4)
    script.read(STATUS, status_word(tables_valid=1), what="swap complete after the record")
    commit_window(script, model, 2, committed=5)

    # mask readback of both copies through tol_commit
    table_read(script, tables, 1, table_address(1, 0, TAB_MASK, 0), 3, what="active masks")
    table_read(script, tables, 2, table_address(0, 1, TAB_MASK, NXW), 3, what="shadow masks")

    failures, _ = run(binary, "commit", script)
    assert not failures, "\n".join(failures)


def test_drain_end(binary):
    """Every view of a pending drain ends together (sections 5.3, 8.1, 8.2, 11.2).

    The testbench stands in for the window: its drain is pending from the third
    cycle after the request and ends with the next record, in the cycle of
    o_record_done, one cycle after the record's last beat.
    """
    rng = random.Random(31)
    script = Script()
    tables = Tables()
    script.reset()
    script.set("grant_mode", 1)
    script.set("noise_delay", 1)
    model = CommitModel(n=64, m=(20, 24), k=(2, 3), rng=rng)
    write_masks(script, tables, model, model.new_masks())
    stage_geometry(script, n=64, m_x=20, m_z=24, g_x=4, g_z=4, k_x=2, k_z=3, w=4, c=2)
    script.write(CRC_EXPECT, tables.crc_value())
    script.write(CTRL, SWAP)
    tables.swap_attempt(True)
    script.idle(10)
    script.write(CTRL, ENABLE)
    script.write(IRQ_STATUS, IRQ_ALL)
    script.pulses(1, 1, 0, "swap of the mask tables")
    script.set("drain_model", 1)
    ready = status_word(tables_valid=1)
    pending = status_word(tables_valid=1, drain=1)
    drain_bits = 1 << IRQ_WINDOW | 1 << IRQ_DRAIN
    number = 0

    def drain():
        script.write(CTRL, ENABLE | DRAIN)
        script.idle(4)
        script.read(STATUS, pending, what="drain pending")

    def final_record(gap, write, addr, data, line, what):
        nonlocal number
        commit_window(script, model, number, committed=2, access=(gap, write, addr, data, line,
                                                                   what))
        number += 1

    # a DRAIN accepted in the cycle after the final record's last beat is a new drain
    drain()
    final_record(1, 1, CTRL, ENABLE | DRAIN, f"B {OKAY}", "DRAIN after the last beat")
    script.pulses(0, 0, 2, "the DRAIN after the last beat is a new drain")
    script.read(STATUS, pending, what="the new drain is pending")
    script.read(CTRL, ENABLE | DRAIN, what="CTRL.DRAIN of the new drain")
    script.read(IRQ_STATUS, drain_bits, what="DRAIN bit of the first drain")
    script.write(IRQ_STATUS, IRQ_ALL)

    # a DRAIN in the cycle of the last beat has no effect
    final_record(0, 1, CTRL, ENABLE | DRAIN, f"B {OKAY}", "DRAIN with the last beat")
    script.pulses(0, 0, 0, "DRAIN with the last beat has no effect")
    script.read(STATUS, ready, what="no drain after a DRAIN with the last beat")
    script.read(IRQ_STATUS, drain_bits, what="DRAIN bit of the second drain")
    script.write(IRQ_STATUS, IRQ_ALL)

    # STATUS and CTRL in the cycles of the last beat and after it
    for gap, addr, value, what in ((0, STATUS, pending, "STATUS with the last beat"),
                                   (1, STATUS, ready, "STATUS after the last beat"),
                                   (0, CTRL, ENABLE | DRAIN, "CTRL with the last beat"),
                                   (1, CTRL, ENABLE, "CTRL after the last beat")):
        drain()
        final_record(gap, 0, addr, 0, f"R {value:08x} {OKAY}", what)
    script.write(IRQ_STATUS, IRQ_ALL)

    # the DRAIN and WINDOW bits are read from the second cycle after the last beat
    for gap, value in ((1, 0), (2, drain_bits)):
        drain()
        final_record(gap, 0, IRQ_STATUS, 0, f"R {value:08x} {OKAY}",
                     f"IRQ_STATUS {gap} cycles after the last beat")
        script.write(IRQ_STATUS, IRQ_ALL)
    script.pulses(0, 0, 6, "one request for each drain")

    # a drain without a final window ends in the cycle of its done
    drain()
    script.write_events(CTRL, ENABLE | DRAIN, 0xF, EVENT_DRAIN_DONE, 0, 1, 0,
                        what="DRAIN in the cycle of the done")
    script.pulses(0, 0, 2, "a DRAIN in the cycle of the done is a new drain")
    script.idle(4)
    script.read(STATUS, pending, what="the drain after the done is pending")
    script.read_events(STATUS, pending, EVENT_DRAIN_DONE, 0, 0, 1,
                       what="STATUS in the cycle before the done")
    drain()
    script.read_events(STATUS, ready, EVENT_DRAIN_DONE, 0, 1, 0,
                       what="STATUS in the cycle of the done")
    script.read(IRQ_STATUS, 1 << IRQ_DRAIN, what="DRAIN bits of the drains without a record")
    script.write(IRQ_STATUS, IRQ_ALL)

    # a flush cancels the drain from the cycle after its write
    for gap, addr, value in ((0, STATUS, pending), (1, STATUS, ready),
                             (1, CTRL, ENABLE | FLUSH)):
        drain()
        script.write_read(CTRL, ENABLE | FLUSH, addr, value, gap,
                          what=f"{'STATUS' if addr == STATUS else 'CTRL'} {gap} cycles after "
                          "the FLUSH write")
        script.write(CTRL, ENABLE)
    script.read(IRQ_STATUS, 0, what="a cancelled drain sets no DRAIN bit")
    script.pulses(0, 0, 4, "one request for each drain")

    failures, _ = run(binary, "drain_end", script)
    assert not failures, "\n".join(failures)


def write_masks_split(script, tables, model, masks, rng):
    """Each mask as a whole junk burst, then two bursts of complementary strobes."""
    for typ in (0, 1):
        for k in range(model.k[typ]):
            addr = table_address(0, typ, TAB_MASK, k * NXW)
            words = words_of(masks[typ][k], model.nx)
            strobes = [rng.choice((0x0F, 0x81, 0x3C, 0x01, 0xFE)) for _ in words]
            table_write(script, tables, 1, addr, random_beats(rng, model.nx, True))
            table_write(script, tables, 2, addr, list(zip(words, strobes)))
            table_write(script, tables, 3, addr, [(rng.getrandbits(64), 0) for _ in words])
            table_write(script, tables, 4, addr,
                        [(word, ~strb & 0xFF) for word, strb in zip(words, strobes)])


def test_commit_mask_strobes(binary):
    rng = random.Random(11)
    script = Script()
    tables = Tables()
    script.reset()
    script.set("grant_mode", 1)
    script.set("noise_delay", 1)

    # byte strobes on one word, merged in order
    addr = table_address(0, 1, TAB_MASK, 500)
    table_write(script, tables, 1, addr, random_beats(rng, 4, True))
    for strb in (0x01, 0x80, 0x3C, 0x00, 0xC3, 0x7E):
        table_write(script, tables, 2, addr, [(rng.getrandbits(64), strb) for _ in range(4)])
    table_read(script, tables, 3, addr, 4, what="merged mask words")

    # partial mask writes and a mask read of the other type in flight together
    read_addr = table_address(0, 1, TAB_MASK, 500)
    write_addr = table_address(0, 0, TAB_MASK, 900)
    table_write(script, tables, 4, write_addr, random_beats(rng, 8, True))
    script.add("awr")
    answers = tables.read(read_addr, 4)
    beats = random_beats(rng, 8)
    resp = tables.write(write_addr, beats)
    script.add(f"aw e {write_addr:x} {len(beats) - 1:x} 3 1")
    for data, strb in beats:
        script.add(f"d {data:x} {strb:x}")
    script.add(f"ar f {read_addr:x} {len(answers) - 1:x} 3 1")
    script.expect_together([f"BB 14 {resp}"] + [
        f"RB 15 {data:016x} {rresp} {int(beat == len(answers) - 1)}"
        for beat, (data, rresp) in enumerate(answers)], "partial writes beside a mask read")
    table_read(script, tables, 5, write_addr, 8, what="after partial writes beside a read")

    # masks loaded in pieces decode like masks loaded whole
    model = CommitModel(n=144, m=(72, 60), k=(12, 7), rng=rng)
    write_masks_split(script, tables, model, model.new_masks(), rng)
    stage_geometry(script, n=144, m_x=72, m_z=60, g_x=4, g_z=4, k_x=12, k_z=7, w=12, c=6)
    script.write(CRC_EXPECT, tables.crc_value())
    script.write(CTRL, SWAP)
    tables.swap_attempt(True)
    script.idle(10)
    script.read(STATUS, status_word(tables_valid=1), what="split masks active")
    script.write(CTRL, ENABLE)
    commit_window(script, model, 0, committed=6)

    # The next mask set is written in pieces while tol_commit folds the active
    # masks, and the active masks are read back at the same time.
    active_masks = model.masks
    next_masks = model.new_masks()
    model.masks = active_masks

    def load_during_fold():
        table_read(script, tables, 6, table_address(1, 0, TAB_MASK, NXW), model.nx,
                   what="active masks read during the fold")
        write_masks_split(script, tables, model, next_masks, rng)

    commit_window(script, model, 1, committed=3, after=load_during_fold)
    table_read(script, tables, 7, table_address(0, 0, TAB_MASK, 0), model.nx,
               what="shadow masks after the fold")
    table_read(script, tables, 8, table_address(0, 1, TAB_MASK, 6 * NXW), model.nx,
               what="shadow masks after the fold")
    script.write(CRC_EXPECT, tables.crc_value())
    script.write(CTRL, ENABLE | SWAP)
    tables.swap_attempt(True)
    script.idle(10)
    script.read(STATUS, status_word(tables_valid=1), what="masks loaded during the fold active")
    model.masks = next_masks
    commit_window(script, model, 2, committed=4)

    failures, _ = run(binary, "mask_strobes", script)
    assert not failures, "\n".join(failures)


# =============================================================================
# Register header
# =============================================================================
HEADER_VALUES = {
    "TOL_REG_ID": ID, "TOL_REG_VERSION": VERSION, "TOL_REG_CTRL": CTRL, "TOL_REG_STATUS": STATUS,
    "TOL_REG_IRQ_STATUS": IRQ_STATUS, "TOL_REG_IRQ_ENABLE": IRQ_ENABLE,
    "TOL_REG_CRC_EXPECT": CRC_EXPECT, "TOL_REG_CRC_VALUE": CRC_VALUE, "TOL_REG_CODE_N": CODE_N,
    "TOL_REG_CODE_X": CODE_X, "TOL_REG_CODE_Z": CODE_Z, "TOL_REG_CFG_WINDOW": CFG_WINDOW,
    "TOL_REG_CFG_ALGO": CFG_ALGO, "TOL_REG_CFG_ITER": CFG_ITER,
    "TOL_REG_CFG_LATENCY": CFG_LATENCY, "TOL_REG_CFG_BUDGET": CFG_BUDGET,
    "TOL_REG_CFG_COST": CFG_COST, "TOL_REG_CFG_INGEST": CFG_INGEST, "TOL_REG_CFG_RATE": CFG_RATE,
    "TOL_REG_WINDOWS": WINDOWS, "TOL_REG_ROUNDS": ROUNDS, "TOL_REG_LATENCY_MAX": LATENCY_MAX,
    "TOL_REG_ITER_LEN": ITER_LEN, "TOL_REG_COUNTER(0)": COUNTER0,
    "TOL_REG_COUNTER(14)": COUNTER0 + 56,
    "TOL_ID_VALUE": REGISTERS[ID][1], "TOL_VERSION_VALUE": REGISTERS[VERSION][1],
    "TOL_CTRL_ENABLE": ENABLE, "TOL_CTRL_FLUSH": FLUSH, "TOL_CTRL_DRAIN": DRAIN,
    "TOL_CTRL_SWAP": SWAP, "TOL_CTRL_CRC_CLEAR": CRC_CLEAR,
    "TOL_STATUS_TABLES_VALID": status_word(tables_valid=1),
    "TOL_STATUS_SWAP_PENDING": status_word(swap_pending=1),
    "TOL_STATUS_SWAP_REFUSED": status_word(refused=1),
    "TOL_PUT(TOL_STATUS_REFUSAL, 7)": status_word(refusal=7),
    "TOL_STATUS_DRAIN_PENDING": status_word(drain=1), "TOL_STATUS_BUSY": status_word(busy=1),
    "TOL_PUT(TOL_STATUS_RING_LEVEL, 31)": status_word(ring=31),
    "TOL_PUT(TOL_STATUS_BACKLOG, 31)": status_word(backlog=31),
    "TOL_STATUS_NOISE_PENDING": status_word(noise=1),
    "TOL_PUT(TOL_CODE_N, 0xFFFF)": REGISTERS[CODE_N][2],
    "TOL_PUT(TOL_CODE_M, 0xFFFF) | TOL_PUT(TOL_CODE_COLW, 0xFF) | TOL_PUT(TOL_CODE_G, 0xFF) | "
    "TOL_PUT(TOL_CODE_K, 0xFF)": REGISTERS[CODE_X][2],
    "TOL_PUT(TOL_WINDOW_W, 0xFF) | TOL_PUT(TOL_WINDOW_C, 0xFF)": REGISTERS[CFG_WINDOW][2],
    "TOL_ALGO_SP | TOL_ALGO_FLOODING | TOL_ALGO_OSD | TOL_PUT(TOL_ALGO_ALPHA, 0xFF) | "
    "TOL_PUT(TOL_ALGO_BETA, 0xFF)": REGISTERS[CFG_ALGO][2],
    "TOL_REFUSAL_COLUMN": REFUSAL_COLUMN,
    "TOL_PUT(TOL_ITER_CAP, 0xFFF) | TOL_PUT(TOL_ITER_RESTARTS, 0xFF) | TOL_PUT(TOL_ITER_OSC, 0xFF)":
        REGISTERS[CFG_ITER][2],
    "TOL_PUT(TOL_INGEST_GAP, 0xFF) | TOL_PUT(TOL_INGEST_CONFIRM, 0xFF) | "
    "TOL_PUT(TOL_INGEST_IDLE, 0xFFFFF)": REGISTERS[CFG_INGEST][2],
    "TOL_PUT(TOL_RATE_INTERVAL, 0xFFFFF) | TOL_PUT(TOL_RATE_BURST, 0xFF)": REGISTERS[CFG_RATE][2],
    "TOL_RESET_CFG_ALGO": REGISTERS[CFG_ALGO][1], "TOL_RESET_CFG_ITER": REGISTERS[CFG_ITER][1],
    "TOL_RESET_CFG_LATENCY": REGISTERS[CFG_LATENCY][1],
    "TOL_RESET_CFG_BUDGET": REGISTERS[CFG_BUDGET][1], "TOL_RESET_CFG_COST": REGISTERS[CFG_COST][1],
    "TOL_RESET_CFG_INGEST": REGISTERS[CFG_INGEST][1], "TOL_RESET_CFG_RATE": REGISTERS[CFG_RATE][1],
    "TOL_IRQ_WINDOW": IRQ_WINDOW, "TOL_IRQ_SWAP_DONE": IRQ_SWAP_DONE, "TOL_IRQ_DRAIN": IRQ_DRAIN,
    "TOL_IRQ_ALL": REGISTERS[IRQ_ENABLE][2], "TOL_FAULT_NUM": 15,
    "TOL_EVENT_OSD_CORRECTED": OSD_CORRECTED, "TOL_EVENT_OSD_FAILED": OSD_FAILED,
    "TOL_REG_COUNTER(TOL_EVENT_OSD_FAILED)": 0x14C,
    "TOL_OSD_REASON_NONE": 0, "TOL_OSD_REASON_VARS": 1, "TOL_OSD_REASON_CHECKS": 2,
    "TOL_OSD_REASON_INCONSISTENT": 3,
    "TOL_TAB_ADDR(1, 1, 5, 431)": table_address(1, 1, TAB_NOISE, 431),
    "TOL_TAB_ADDR(0, 0, 4, 4095)": table_address(0, 0, TAB_MASK, 4095),
    "TOL_TAB_ROW_WORDS(36, 32)": TABLE_WORDS[TAB_ROW],
    "TOL_TAB_CMAP_WORDS(576)": TABLE_WORDS[TAB_CMAP],
    "TOL_TAB_GROUP_WORDS(36)": TABLE_WORDS[TAB_GROUP],
    "TOL_TAB_LAYER_WORDS(36, 12)": TABLE_WORDS[TAB_LAYER],
    "TOL_TAB_MASK_WORDS(64, 1152)": TABLE_WORDS[TAB_MASK],
    "TOL_TAB_NOISE_WORDS(1152, 576)": TABLE_WORDS[TAB_NOISE],
    "TOL_TAB_COL_WORDS(1152)": TABLE_WORDS[TAB_COL],
    "TOL_TAB_ADDR(0, 1, TOL_TAB_COL, 2303)": table_address(0, 1, TAB_COL, 2303),
    "TOL_COL_COUNT_MASK << TOL_COL_COUNT_SHIFT": 0xF, "TOL_COL_CHECKS_MAX": 8,
    "(unsigned long long)TOL_COL_CHECK_MASK << TOL_COL_CHECK_SHIFT(0)": 0x3FF << 4,
    "(unsigned long long)TOL_COL_CHECK_MASK << TOL_COL_CHECK_SHIFT(5)": 0x3FF << 54,
    "(unsigned long long)TOL_COL_CHECK_MASK << TOL_COL_CHECK_SHIFT(6)": 0x3FF,
    "(unsigned long long)TOL_COL_CHECK_MASK << TOL_COL_CHECK_SHIFT(7)": 0x3FF << 10,
    "TOL_COL_CHECK_WORD(5)": 0, "TOL_COL_CHECK_WORD(6)": 1, "TOL_COL_CHECK_WORD(7)": 1,
    "TOL_ROW_CHECK_MASK << TOL_ROW_CHECK_SHIFT": 0x3FF,
    "(unsigned long long)TOL_ROW_COL_MASK << TOL_ROW_COL_SHIFT(3)": 0x7FF << (26 + 33 - 10),
    "(unsigned long long)TOL_ROW_COL_MASK << TOL_ROW_COL_SHIFT(5)": 0x7FF << (26 + 11 - 10),
    "TOL_PUT(TOL_CMAP_POS, 0xFF) | TOL_PUT(TOL_CMAP_GROUP, 0xFF)": 0x1F | 0x3F << 8,
    "TOL_PUT(TOL_GROUP_ROWS, 0xFF) | TOL_PUT(TOL_GROUP_SLOTS, 0xFF)": 0x3F | 0x7 << 8,
    "TOL_PUT(TOL_LAYER_ROUND, 0xFF) | TOL_PUT(TOL_LAYER_GROUP, 0xFF)": 0xF | 0x3F << 8,
    "TOL_NOISE_C_MIN": 1986, "TOL_NOISE_C_MAX": 17872,
    "TOL_RESP_OKAY": OKAY, "TOL_RESP_SLVERR": SLVERR, "TOL_RESP_DECERR": DECERR,
}
# output record fields of interface section 7 as (beat, name, lsb, width)
RECORD_FIELDS = [
    (0, "WINDOW", 0, 32), (0, "TAG", 32, 16), (0, "COMMITTED", 48, 4), (0, "LENGTH", 52, 4),
    (0, "FINAL", 56, 1), (1, "ITER_X", 0, 8), (1, "ITER_Z", 8, 8), (1, "RESTARTS_X", 16, 4),
    (1, "RESTARTS_Z", 20, 4), (1, "ERASED", 24, 4), (1, "CONV_X", 28, 1), (1, "CONV_Z", 29, 1),
    (1, "UNCONV_X", 30, 1), (1, "UNCONV_Z", 31, 1), (1, "BUDGET_X", 32, 1), (1, "BUDGET_Z", 33, 1),
    (1, "OSD_CORRECTED_X", 34, 1), (1, "OSD_CORRECTED_Z", 35, 1), (1, "OSD_FAILED_X", 36, 1),
    (1, "OSD_FAILED_Z", 37, 1), (1, "OSD_REASON_X", 38, 2), (1, "OSD_REASON_Z", 40, 2),
    (1, "SWEEP_SATISFIED_X", 42, 1), (1, "SWEEP_SATISFIED_Z", 43, 1),
]
for beat, name, lsb, width in RECORD_FIELDS:
    field = f"TOL_REC{beat}_{name}"
    HEADER_VALUES[f"(unsigned long long){field}_MASK << {field}_SHIFT"] = ((1 << width) - 1) << lsb
# 2 header beats, 2 NX corrections, MX and MZ boundary flips, 4 logical beats
HEADER_VALUES["TOL_REC_BEATS(1152, 576, 576)"] = 2 + 2 * 18 + 9 + 9 + 4
HEADER_VALUES["TOL_REC_BEATS(144, 72, 72)"] = 2 + 2 * 3 + 2 + 2 + 4
HEADER_VALUES.update({f"TOL_FAULT_{name}": number for name, number in FAULT.items()})
HEADER_VALUES.update({f"TOL_TAB_{name}": number for name, number in
                      dict(ROW=0, CMAP=1, GROUP=2, LAYER=3, MASK=4, NOISE=5, COL=6).items()})


def test_register_header():
    compiler = shutil.which("cc") or shutil.which("gcc")
    assert compiler, "no C compiler to check sw/tol_regs.h"
    source = ['#include <stdio.h>', '#include "tol_regs.h"', "int main(void) {"]
    for expression in HEADER_VALUES:
        source.append(f'  printf("%llx\\n", (unsigned long long)({expression}));')
    source += ["  return 0;", "}"]
    OUT.mkdir(parents=True, exist_ok=True)
    (OUT / "regs_check.c").write_text("\n".join(source) + "\n")
    subprocess.run([compiler, "-std=c99", "-Wall", "-Wextra", "-Werror", "-pedantic",
                    f"-I{vsim.ROOT / 'sw'}", str(OUT / "regs_check.c"), "-o",
                    str(OUT / "regs_check")], check=True)
    values = subprocess.run([str(OUT / "regs_check")], check=True, capture_output=True,
                            text=True).stdout.split()
    wrong = [f"{expression}: {int(value, 16):#x}, specification {expected:#x}"
             for (expression, expected), value in zip(HEADER_VALUES.items(), values)
             if int(value, 16) != expected]
    assert len(values) == len(HEADER_VALUES)
    assert not wrong, "\n".join(wrong)


if __name__ == "__main__":
    raise SystemExit(pytest.main([__file__, "-q"]))
