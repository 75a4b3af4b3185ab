# Engine registers over APB

from cocotb.triggers import FallingEdge, Lock, RisingEdge
from cocotbext.apb import ApbMaster

from model.crypto import key_registers

from .ports import apb_bus

ID = 0x000
CTRL = 0x004
STATUS = 0x008
CMD = 0x00C
CMD_STATUS = 0x010
KEY0 = 0x020
DATA_BASE_LO = 0x040
DATA_BASE_HI = 0x044
DATA_PAGES = 0x048
CTR_BASE_LO = 0x04C
CTR_BASE_HI = 0x050
TAG_BASE_LO = 0x054
TAG_BASE_HI = 0x058
TREE_BASE_LO = 0x05C
TREE_BASE_HI = 0x060
TREE_LEVELS = 0x064
TREE_BYTES_LO = 0x068
TREE_BYTES_HI = 0x06C
REKEY_SHARE = 0x070
ERR_STATUS = 0x080
ERR_ADDR_LO = 0x084
ERR_ADDR_HI = 0x088
ERR_COUNT = 0x08C
IRQ_EN = 0x090
CNT_READS = 0x0A0
CNT_WRITES = 0x0A4
CNT_BYPASS = 0x0A8
CNT_CTR_MISS = 0x0AC
CNT_TAG_MISS = 0x0B0
CNT_REKEY = 0x0B4
ROOT = 0x800

# Layout registers, their names and the bits they hold
LAYOUT_FIELDS = (
    (DATA_BASE_LO, "DATA_BASE_LO", 0xFFFFF000),
    (DATA_BASE_HI, "DATA_BASE_HI", 0xFF),
    (DATA_PAGES, "DATA_PAGES", 0x1FFFFFF),
    (CTR_BASE_LO, "CTR_BASE_LO", 0xFFFFFFC0),
    (CTR_BASE_HI, "CTR_BASE_HI", 0xFF),
    (TAG_BASE_LO, "TAG_BASE_LO", 0xFFFFFFC0),
    (TAG_BASE_HI, "TAG_BASE_HI", 0xFF),
    (TREE_BASE_LO, "TREE_BASE_LO", 0xFFFFFFC0),
    (TREE_BASE_HI, "TREE_BASE_HI", 0xFF),
)

ID_VALUE = 0x4D454501

# CTRL
ENABLE = 1 << 0
BYPASS_EN = 1 << 1
FAIL_LOCK = 1 << 2

# STATUS
ENABLED = 1 << 0
KEY_VALID = 1 << 1
KEY_FRESH = 1 << 2
INIT_DONE = 1 << 3
LOCKDOWN = 1 << 4
IDLE = 1 << 5

# CMD bits and their CMD_STATUS fields
KEY_LOAD = 0
INIT = 1
FLUSH = 2
COMMAND_NAMES = {KEY_LOAD: "KEY_LOAD", INIT: "INIT", FLUSH: "FLUSH"}
COMMAND_STATUS_SHIFT = {KEY_LOAD: 0, INIT: 4, FLUSH: 8}
BUSY = 1
DONE = 2
ERROR = 4
ENABLE_ERROR = 1 << 12

# ERR_STATUS
ERR_DATA_TAG = 1 << 0
ERR_NODE_TAG = 1 << 1
ERR_READ = 1 << 2
ERR_WRITE = 1 << 3
ERR_REKEY = 1 << 4
ERR_ALL = 0x1F


class CommandError(Exception):
    pass


def command_bits(command, field):
    return field << COMMAND_STATUS_SHIFT[command]


class Registers:
    """APB access, key load, geometry, commands, enable and error registers."""

    def __init__(self, env, seed=1):
        self.env = env
        self.apb = ApbMaster(apb_bus(env.dut), env.clock, seednum=seed)
        self.apb.log.setLevel("WARNING")
        self.apb.return_int = True
        self.lock = Lock()

    # One access at a time, because the APB master hands read data to whichever task looks first
    async def read(self, address, error_expected=False):
        async with self.lock:
            return await self.apb.read(address, error_expected=error_expected)

    async def write(self, address, value, error_expected=False):
        async with self.lock:
            await self.apb.write(address, value & 0xFFFFFFFF, error_expected=error_expected)

    async def probe(self, address, value=None, strobe=0xF):
        """One access driven by hand; returns (read data, PSLVERR) and never raises."""
        async with self.lock:
            bus = self.apb.bus
            clock = self.env.clock
            await RisingEdge(clock)
            await FallingEdge(clock)
            bus.paddr.value = address
            bus.pwrite.value = 0 if value is None else 1
            bus.pwdata.value = 0 if value is None else value & 0xFFFFFFFF
            bus.pstrb.value = strobe
            bus.psel.value = 1
            bus.penable.value = 0
            await RisingEdge(clock)
            bus.penable.value = 1
            await RisingEdge(clock)
            while not int(bus.pready.value):
                await RisingEdge(clock)
            data = int(bus.prdata.value)
            error = bool(int(bus.pslverr.value))
            bus.psel.value = 0
            bus.penable.value = 0
            bus.pwrite.value = 0
            return data, error

    async def write_address(self, low_register, address):
        await self.write(low_register, address & 0xFFFFFFFF)
        await self.write(low_register + 4, address >> 32 & 0xFF)

    # Key and geometry

    async def write_key(self, key):
        for index, word in enumerate(key_registers(key)):
            await self.write(KEY0 + 4 * index, word)

    async def write_geometry(self, geometry):
        await self.write_address(DATA_BASE_LO, geometry.data_base)
        await self.write(DATA_PAGES, geometry.pages)
        await self.write_address(CTR_BASE_LO, geometry.counter_base)
        await self.write_address(TAG_BASE_LO, geometry.tag_base)
        await self.write_address(TREE_BASE_LO, geometry.tree_base)

    async def tree_shape(self):
        """TREE_LEVELS and TREE_BYTES as read back."""
        levels = await self.read(TREE_LEVELS) & 0x7
        low = await self.read(TREE_BYTES_LO)
        high = await self.read(TREE_BYTES_HI) & 0xFF
        return levels, high << 32 | low

    # Commands

    async def command_status(self):
        return await self.read(CMD_STATUS)

    async def start(self, command):
        """Clear the command's done and error bits and start it without waiting."""
        await self.write(CMD_STATUS, command_bits(command, DONE | ERROR))
        await self.write(CMD, 1 << command)

    async def wait(self, command, timeout=200000, poll=16, progress=None):
        """Wait for done or error; True when done without error. Notes the wait every progress cycles."""
        waited = 0
        reported = 0
        while True:
            if progress and waited - reported >= progress:
                reported = waited
                self.env.note(f"{COMMAND_NAMES[command]} busy for {waited} cycles")
            status = await self.read(CMD_STATUS) >> COMMAND_STATUS_SHIFT[command]
            if status & ERROR:
                return False
            if status & DONE:
                return True
            if waited >= timeout:
                raise CommandError(f"{COMMAND_NAMES[command]} not complete after {timeout} cycles")
            for _ in range(poll):
                await RisingEdge(self.env.clock)
            waited += poll + 4

    async def command(self, command, timeout=200000, allow_refusal=False):
        await self.start(command)
        completed = await self.wait(command, timeout)
        if not completed and not allow_refusal:
            raise CommandError(f"{COMMAND_NAMES[command]} refused or failed")
        return completed

    async def key_load(self, key, **options):
        await self.write_key(key)
        return await self.command(KEY_LOAD, **options)

    async def init(self, **options):
        return await self.command(INIT, **options)

    async def flush(self, **options):
        return await self.command(FLUSH, **options)

    # Control

    async def control(self):
        return await self.read(CTRL)

    async def set_control(self, enable=False, bypass=False, fail_lock=True):
        value = (ENABLE if enable else 0) | (BYPASS_EN if bypass else 0) | (FAIL_LOCK if fail_lock else 0)
        await self.write(CTRL, value)

    async def status(self):
        return await self.read(STATUS)

    # Errors and the root

    async def error_registers(self):
        """ERR_STATUS, ERR_ADDR and ERR_COUNT."""
        status = await self.read(ERR_STATUS)
        low = await self.read(ERR_ADDR_LO)
        high = await self.read(ERR_ADDR_HI)
        count = await self.read(ERR_COUNT)
        return status, (high & 0xFF) << 32 | low, count

    async def clear_errors(self):
        await self.write(ERR_STATUS, ERR_ALL)
        await self.write(ERR_COUNT, 0)

    async def root(self):
        """The 64 root counters of 56 bits."""
        counters = []
        for index in range(64):
            low = await self.read(ROOT + 8 * index)
            high = await self.read(ROOT + 8 * index + 4) & 0xFFFFFF
            counters.append(high << 32 | low)
        return counters
