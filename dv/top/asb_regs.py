# =============================================================================
# asb_regs.py : register map and access layer over APB
# =============================================================================

from cocotbext.apb import ApbMaster
from cocotbext.apb.apb_bus import Apb4Bus

ID_VALUE = 0x41534246
# release 1.0, major in bits 31:16 and minor in bits 15:0
VERSION_VALUE = 0x00010000

REGS = {
    "ID": 0x000,
    "BUILD": 0x004,
    "MAP": 0x008,
    "STATUS": 0x00C,
    "RX_RST": 0x010,
    "TX_RST": 0x014,
    "SCALE": 0x018,
    "SYNC": 0x01C,
    "INT_STATUS": 0x020,
    "INT_ENABLE": 0x024,
    "SNAPSHOT": 0x028,
    "MAP_CLR": 0x02C,
    "VERSION": 0x030,
}

RESET_VALUES = {"MAP": 0, "RX_RST": 0, "TX_RST": 0, "SCALE": 0x2020,
                "SYNC": 0x00030204, "INT_ENABLE": 0}

COUNTER_BASE = 0x100
COUNTER_STRIDE = 0x40
COUNTERS = {
    "PREFEC_LO": 0x00, "PREFEC_HI": 0x04, "CORR_LO": 0x08, "CORR_HI": 0x0C,
    "UNCORR": 0x10, "SLOT_USED": 0x14, "SLOT_LENT": 0x18, "SLOT_BORROWED": 0x1C,
    "TAIL_REJECT": 0x20, "DEC_FAIL": 0x24, "ABANDON": 0x28, "LATE_REJECT": 0x2C,
    "FLIP_STALL": 0x30, "EGR_DROP": 0x34, "TX_UNDERRUN": 0x38, "TX_DISCARD": 0x3C,
}
HIST_BASE = 0x200
HIST_BINS = 16

# interrupt events per channel, bit 8 ch + e
INT_EVENTS = {"LOF": 0, "LOCK": 1, "UNCORR": 2, "ABANDON": 3, "LATE_REJECT": 4,
              "EGR_CUT": 5, "TX_UNDERRUN": 6, "STALE": 7}


def counter_addr(ch, name):
    return COUNTER_BASE + COUNTER_STRIDE * ch + COUNTERS[name]


def hist_addr(ch, b):
    return HIST_BASE + COUNTER_STRIDE * ch + 4 * b


def int_bit(ch, event):
    return 1 << (8 * ch + INT_EVENTS[event])


def sync_value(thr=4, lock=2, unlock=3):
    return (thr & 0xF) | ((lock & 0xF) << 8) | ((unlock & 0xF) << 16)


def apb_bus(dut):
    signals = {"psel": "i_psel", "pwrite": "i_pwrite", "paddr": "i_paddr",
               "pwdata": "i_pwdata", "pready": "o_pready", "prdata": "o_prdata"}
    optional = {"penable": "i_penable", "pstrb": "i_pstrb", "pprot": "i_pprot",
                "pslverr": "o_pslverr"}
    return Apb4Bus(dut, None, signals=signals, optional_signals=optional)


class Registers:
    """Register access by name, with counter snapshots."""

    def __init__(self, dut, seed=1):
        self.apb = ApbMaster(apb_bus(dut), dut.i_pclk, seednum=seed)
        self.apb.return_int = True
        self.apb.log.setLevel("WARNING")

    async def read(self, name_or_addr, error=False):
        addr = REGS.get(name_or_addr, name_or_addr)
        return await self.apb.read(addr, error_expected=error)

    async def write(self, name_or_addr, value, strb=-1, error=False):
        addr = REGS.get(name_or_addr, name_or_addr)
        await self.apb.write(addr, value, strb=strb, error_expected=error)

    async def snapshot(self):
        await self.write("SNAPSHOT", 1)

    async def counters(self, channels, names=None, take=True):
        """Counter values per channel from a fresh snapshot."""
        if take:
            await self.snapshot()
        names = names or list(COUNTERS)
        out = {}
        for ch in channels:
            out[ch] = {}
            for n in names:
                out[ch][n] = await self.read(counter_addr(ch, n))
        return out

    async def set_map(self, chmap):
        """Hold every channel in soft reset, write MAP, read it back."""
        await self.write("RX_RST", 0xF)
        await self.write("TX_RST", 0xF)
        await self.write("MAP", chmap)
        got = await self.read("MAP")
        assert got & 3 == chmap, f"MAP write refused: read {got:#x}"
