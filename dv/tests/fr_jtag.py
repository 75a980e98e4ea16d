"""TAP and segment-network driver on cocotbext-jtag."""
import logging

from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotbext.jtag import JTAGBus, JTAGDevice, JTAGDriver

IR_IDCODE = 0b0001
IR_SEGNET = 0b1000
IR_SNAPSHOT = 0b1001
IR_BYPASS = 0b1111
IR_CAPTURE = 0b0001
IDCODE_DEFAULT = 0x1F0DF001

SEG_TOP = 0
SEG_HOST = 1
SEG_CAP = 2
SEG_MBIST = 3
SEG_BIRA = 4
SEG_FUSE = 5
SEG_LBIST = 6
NUM_SEGS = 7

# segment index: (register bits, write bits)
SEGMENTS = {
    SEG_TOP: (32, 1),
    SEG_HOST: (64, 4),
    SEG_CAP: (64, 53),
    SEG_MBIST: (96, 62),
    SEG_BIRA: (96, 4),
    SEG_FUSE: (64, 14),
    SEG_LBIST: (176, 114),
}

# write fields at clk reset, as (lsb, width, value)
RESET_FIELDS = {
    SEG_CAP: [(0, 8, 1), (8, 8, 1), (16, 12, 100), (28, 12, 100), (40, 4, 0xF)],
    SEG_FUSE: [(2, 8, 20), (10, 4, 2)],
}

# host segment: SOURCE and KEEP are shadow fields that read back the last value written, and the read
# bits show the values in effect
HOST_CLEAR_COUNTERS = 0
HOST_FORCE_UNCONFIGURED = 1
HOST_SOURCE = 2
HOST_KEEP = 3
HOST_PENDING = 56
HOST_UNCONFIGURED = 57
HOST_RESYNC = 58
HOST_HOLD = 59
HOST_SOURCE_ACTIVE = 60
HOST_KEEP_ACTIVE = 61
HOST_CREDIT_WAIT = 62

# action bits, which never stay set in the shadow
ACTION_BITS = {
    SEG_TOP: [0],
    SEG_HOST: [0, 1],
    SEG_CAP: [52],
    SEG_MBIST: [0, 5, 26],
    SEG_BIRA: [],
    SEG_FUSE: [0, 1],
    SEG_LBIST: [0, 1],
}


# LBIST segment: action bits, write fields as (lsb, width), read bits
LBIST_START = 0
LBIST_ABORT = 1
LBIST_PATTERNS = (2, 16)
LBIST_SEED = (18, 64)
LBIST_EXPECTED = (82, 32)
LBIST_FIELDS = (1 << 114) - 4
LBIST_FLAGS = ("BUSY", "PENDING", "DONE", "PASS", "FAIL", "REFUSED", "ABORTED", "CAP_FAULT")
LBIST_FLAGS_LSB = 114
LBIST_COMPLETED = (122, 16)
LBIST_SIGNATURE = (138, 32)

# top segment bits that follow the LBIST segment
TOP_LBIST_BUSY = 23
TOP_LBIST_FAIL = 24


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def set_field(value, lsb, width, new):
    mask = ((1 << width) - 1) << lsb
    return (value & ~mask) | ((new << lsb) & mask)


def lbist_value(patterns=0, seed=0, expected=0, start=False, abort=False):
    """Write bits of an LBIST segment update."""
    value = set_field(0, *LBIST_PATTERNS, patterns)
    value = set_field(value, *LBIST_SEED, seed)
    value = set_field(value, *LBIST_EXPECTED, expected)
    return value | int(start) << LBIST_START | int(abort) << LBIST_ABORT


def lbist_status(value):
    """Named fields of an LBIST segment read: the flags as 0 or 1, COMPLETED, SIGNATURE and the write fields."""
    status = {name: value >> (LBIST_FLAGS_LSB + index) & 1 for index, name in enumerate(LBIST_FLAGS)}
    status["COMPLETED"] = field(value, *LBIST_COMPLETED)
    status["SIGNATURE"] = field(value, *LBIST_SIGNATURE)
    status["fields"] = value & LBIST_FIELDS
    return status


def reset_write_fields(seg):
    value = 0
    for lsb, width, init in RESET_FIELDS.get(seg, []):
        value = set_field(value, lsb, width, init)
    return value


def chain_layout(open_mask):
    """Bit positions from the TDO end: {('sib', i) or ('seg', i): offset}."""
    layout = {}
    offset = 0
    for seg in range(NUM_SEGS):
        layout[("sib", seg)] = offset
        offset += 1
        if open_mask >> seg & 1:
            layout[("seg", seg)] = offset
            offset += SEGMENTS[seg][0]
    return layout, offset


class FrDevice(JTAGDevice):
    def __init__(self, idcode):
        super().__init__(name="fr_tap", idcode=idcode, ir_len=4)
        self.add_jtag_reg("IDCODE", 32, IR_IDCODE)
        self.add_jtag_reg("SEGNET", NUM_SEGS, IR_SEGNET)
        self.add_jtag_reg("SNAPSHOT", 32, IR_SNAPSHOT)


class FrJtag:
    """Scans through cocotbext-jtag plus a shadow of the segment network state."""

    def __init__(self, dut, period_ns=20, idcode=IDCODE_DEFAULT, idle=8):
        self.dut = dut
        self.period_ns = period_ns
        self.device = FrDevice(idcode)
        bus = JTAGBus(dut, signals={"tck": "tck", "tms": "tms", "tdi": "tdi", "tdo": "tdo"})
        self.driver = JTAGDriver(bus, period=period_ns, unit="ns", logging_enabled=False)
        self.driver.log.setLevel(logging.WARNING)
        self.driver.suppress_log = True
        # an IR scan on every access keeps the driver independent of TAP state
        self.driver.explict_ir = True
        self.driver.add_device(self.device)
        self.device.idle_delay = idle
        self.open_mask = 0
        self.shadow = {seg: reset_write_fields(seg) for seg in range(NUM_SEGS)}
        self.last_ir_capture = None
        self.tdo_en_seen = True

    # plain TAP access

    async def trst(self, cycles=4):
        """Pulse trst_n with TCK stopped; the TAP and the shadow go to reset."""
        self.dut.trst_n.value = 1
        await Timer(1, unit="ns")
        self.dut.trst_n.value = 0
        await Timer(cycles * self.period_ns, unit="ns")
        self.dut.trst_n.value = 1
        await Timer(self.period_ns, unit="ns")
        self.after_tap_reset()

    async def trst_then_dr(self, width, low_cycles=4):
        """Pulse trst_n with TCK running, then a DR scan under the reset instruction whose first TCK rising
        edge comes half a period after trst_n rises. Returns (captured DR, tdo_en low throughout the pulse).

        The edges are driven here rather than by the driver, whose first edge after a reset carries TMS
        high and so would pass unnoticed if the TAP missed it.
        """
        dut = self.dut
        self.driver.clock_gated = True
        dut.tms.value = 1
        await FallingEdge(dut.tck)
        dut.trst_n.value = 0
        tdo_en_low = True
        for _ in range(low_cycles):
            await FallingEdge(dut.tck)
            tdo_en_low &= dut.tdo_en.value == 0
        self.after_tap_reset()
        # Test-Logic-Reset, Run-Test/Idle, Select-DR, Capture-DR, then width shifts, Exit1, Update, Idle
        tms = [0, 1, 0, 0] + [0] * (width - 1) + [1, 1, 0]
        captured = 0
        for edge, level in enumerate(tms):
            dut.tms.value = level
            if edge == 0:
                dut.trst_n.value = 1
            await ReadOnly()
            # edges 4 to 3 + width shift bits 0 up out of TDO, which changed on the falling edge before
            if 4 <= edge < 4 + width:
                try:
                    bit = int(dut.tdo.value)
                except ValueError:
                    bit = 0
                captured |= bit << (edge - 4)
            await FallingEdge(dut.tck)
        self.driver.tx_fsm.state = "RUN_TEST_IDLE"
        self.driver.clock_gated = False
        return captured, tdo_en_low

    def segnet_vector(self, writes=None, next_open=None):
        """The SEGNET shift vector and its length for writes over the shadow, as segnet() builds it."""
        writes = writes or {}
        if next_open is None:
            next_open = self.open_mask
        layout, length = chain_layout(self.open_mask)
        vector = 0
        for seg in range(NUM_SEGS):
            vector |= (next_open >> seg & 1) << layout[("sib", seg)]
            if ("seg", seg) in layout:
                value = writes.get(seg, self.shadow[seg]) & ((1 << SEGMENTS[seg][0]) - 1)
                vector |= value << layout[("seg", seg)]
        return vector, length

    async def bitbang(self, tms_bits, tdi_bits=None, at_rise=None):
        """Drive one TMS and TDI bit per TCK cycle with TCK running, each set on the falling edge before
        its rising edge. Returns TDO as seen just before each rising edge. at_rise(index), when given, is
        called at every rising edge, so a test can start something at an exact edge.

        The driver's state machines are not told what happened; the caller puts them right.
        """
        dut = self.dut
        tdi_bits = tdi_bits or [0] * len(tms_bits)
        # TMS low first, so the edge that restarts TCK keeps the TAP in Run-Test/Idle
        dut.tms.value = 0
        self.driver.clock_gated = True
        await FallingEdge(dut.tck)
        tdo = []
        for index, (tms, tdi) in enumerate(zip(tms_bits, tdi_bits)):
            dut.tms.value = tms
            dut.tdi.value = tdi
            await ReadOnly()
            try:
                tdo.append(int(dut.tdo.value))
            except ValueError:
                tdo.append(None)
            await RisingEdge(dut.tck)
            if at_rise is not None:
                at_rise(index)
            await FallingEdge(dut.tck)
        self.driver.clock_gated = False
        return tdo

    @staticmethod
    def dr_sequence(width, value=0, from_reset=False):
        """TMS and TDI bits of a DR scan from Run-Test/Idle (or Test-Logic-Reset) back to Run-Test/Idle.

        Returns (tms, tdi, first shift edge, Update-DR edge): the shift edges are first to
        first + width - 1, and the Update-DR edge is the rising edge that enters Update-DR.
        """
        lead = [0, 1, 0, 0] if from_reset else [1, 0, 0]
        tms = lead + [0] * (width - 1) + [1, 1, 0]
        first = len(lead)
        tdi = [0] * first + [(value >> i) & 1 for i in range(width)] + [0, 0]
        return tms, tdi, first, first + width

    @staticmethod
    def ir_sequence(ir, ir_len=4):
        """TMS and TDI bits of an IR scan from Run-Test/Idle back to Run-Test/Idle."""
        tms = [1, 1, 0, 0] + [0] * (ir_len - 1) + [1, 1, 0]
        tdi = [0] * 4 + [(ir >> i) & 1 for i in range(ir_len)] + [0, 0]
        return tms, tdi

    def synced_idle(self):
        """Tell the driver that the TAP is in Run-Test/Idle after a bit-banged sequence."""
        self.driver.tx_fsm.state = "RUN_TEST_IDLE"
        self.driver.rx_fsm.state = "RUN_TEST_IDLE"

    def after_tap_reset(self):
        self.driver.tx_fsm.reset_state()
        self.driver.rx_fsm.reset_state()
        self.driver.tx_fsm.explict_ir = True
        self.open_mask = 0

    def after_clk_reset(self):
        self.shadow = {seg: reset_write_fields(seg) for seg in range(NUM_SEGS)}

    async def tlr(self):
        await self.driver.reset_fsm(6)
        self.after_tap_reset()

    async def idle(self, cycles):
        """Run TCK in Run-Test/Idle so the snapshot and handshakes move on."""
        # The driver leaves TMS high after a scan, ready for Select-DR, so we
        # pull it low and restart its state machine from Run-Test/Idle.
        self.dut.tms.value = 0
        self.driver.tx_fsm.state = "RUN_TEST_IDLE"
        self.driver.clock_gated = True
        for _ in range(cycles):
            await FallingEdge(self.dut.tck)
        self.driver.clock_gated = False

    async def scan(self, ir, width, value=0):
        """IR scan of ir then a DR scan of width bits; returns the captured DR."""
        register = self.device.addresses.get(ir)
        if register is None:
            self.device.add_jtag_reg(f"IR_{ir:04b}", width, ir)
            register = self.device.addresses[ir]
        register.width = width
        self.driver.ret_val = None
        await self.driver.write(ir, value & ((1 << width) - 1))
        self.last_ir_capture = self.driver.ir_val_out
        return self.driver.ret_val

    async def scan_dr_only(self, width):
        """DR scan of zeros under the current instruction, with no IR scan."""
        self.driver.ret_val = None
        return await self.driver.shift_dr(width)

    async def idcode(self):
        return await self.scan(IR_IDCODE, 32, 0)

    async def snapshot(self):
        return await self.scan(IR_SNAPSHOT, 32, 0)

    async def bypass(self, value, width, ir=IR_BYPASS):
        """Shift value through BYPASS; returns what came out (value << 1 if it is one bit)."""
        return await self.scan(ir, width, value)

    # segment network

    async def segnet(self, writes=None, next_open=None):
        """One SEGNET scan over the current chain.

        writes maps an open segment to the value shifted into its register; segments not
        in writes get their shadow, so nothing changes. next_open sets the insertion bits.
        Returns {segment: captured register} and checks the captured insertion bits.
        """
        writes = writes or {}
        if next_open is None:
            next_open = self.open_mask
        layout, length = chain_layout(self.open_mask)
        vector = 0
        for seg in range(NUM_SEGS):
            vector |= (next_open >> seg & 1) << layout[("sib", seg)]
            if ("seg", seg) in layout:
                seg_bits = SEGMENTS[seg][0]
                value = writes.get(seg, self.shadow[seg]) & ((1 << seg_bits) - 1)
                vector |= value << layout[("seg", seg)]
        captured = await self.scan(IR_SEGNET, length, vector)
        result = {}
        for seg in range(NUM_SEGS):
            sib = captured >> layout[("sib", seg)] & 1
            expected = self.open_mask >> seg & 1
            assert sib == expected, f"insertion bit {seg} captured {sib}, expected {expected}"
            if ("seg", seg) in layout:
                result[seg] = field(captured, layout[("seg", seg)], SEGMENTS[seg][0])
        for seg, value in writes.items():
            if self.open_mask >> seg & 1:
                keep = value & ((1 << SEGMENTS[seg][1]) - 1)
                for bit in ACTION_BITS[seg]:
                    keep &= ~(1 << bit)
                self.shadow[seg] = keep
        self.open_mask = next_open
        return result

    async def probe_length(self, probe=0xA5, probe_bits=8):
        """Shift probe_bits past the chain and return where the probe came out.

        The chain is refilled with its current contents (shadow and insertion bits),
        so the update that follows changes nothing.
        """
        layout, length = chain_layout(self.open_mask)
        vector = 0
        for seg in range(NUM_SEGS):
            vector |= (self.open_mask >> seg & 1) << layout[("sib", seg)]
            if ("seg", seg) in layout:
                vector |= self.shadow[seg] << layout[("seg", seg)]
        total = length + probe_bits
        captured = await self.scan(IR_SEGNET, total, probe | vector << probe_bits)
        if field(captured, length, probe_bits) == probe:
            return length
        for offset in range(total - probe_bits + 1):
            if field(captured, offset, probe_bits) == probe:
                return offset
        return None

    async def open(self, mask):
        return await self.segnet(next_open=mask)

    async def read_seg(self, seg, settle=16):
        """Capture one segment, opening it first if needed, and check its write fields."""
        if not self.open_mask >> seg & 1:
            await self.open(self.open_mask | 1 << seg)
        if settle:
            await self.idle(settle)
        value = (await self.segnet())[seg]
        return value

    async def write_seg(self, seg, value, settle=8):
        """Shift value into a segment's register and update it; returns the capture."""
        if not self.open_mask >> seg & 1:
            await self.open(self.open_mask | 1 << seg)
        captured = (await self.segnet({seg: value}))[seg]
        if settle:
            await self.idle(settle)
        return captured

    async def write_fields(self, seg, fields, settle=8):
        """Write (lsb, width, value) fields over the shadow of the write bits."""
        value = self.shadow[seg]
        for lsb, width, new in fields:
            value = set_field(value, lsb, width, new)
        return await self.write_seg(seg, value, settle)
