# Register access over APB

from cocotb.triggers import FallingEdge, Lock, RisingEdge
from cocotbext.apb import ApbMaster

from .ports import apb_bus

ID = 0x000
VERSION = 0x004
PARAMS0 = 0x008
PARAMS1 = 0x00C
CTRL = 0x010
STATUS = 0x014
META_BASE_LO = 0x020
META_BASE_HI = 0x024
RING_BASE_LO = 0x028
RING_BASE_HI = 0x02C
RING_ENTRIES = 0x030
PAGE_COUNT = 0x034
RESERVE = 0x038
MIG_SHARE = 0x03C
HOT_THRESHOLD = 0x040
COLD_THRESHOLD = 0x044
DEAD_THRESHOLD = 0x048
CMD = 0x060
CMD_BUSY = 0x064
CMD_DONE = 0x068
CMD_ERROR = 0x06C
INIT_FIRST = 0x080
INIT_COUNT = 0x084
POOL_BASE = 0x088
POOL_COUNT = 0x08C
WALK_FIRST = 0x090
WALK_COUNT = 0x094
PAGE_OP_PAGE = 0x098
PAGE_OP_KIND = 0x09C
BASE_INDEX = 0x0A0
BASE_DATA = 0x0C0
ERR_STATUS = 0x100
ERR_ADDR_LO = 0x104
ERR_ADDR_HI = 0x108
ERR_COUNT = 0x10C
IRQ_ENABLE = 0x110
IRQ_STATUS = 0x114
COUNTERS = 0x180
SHADOW_REGIONS = 0x200
ACTIVE_REGIONS = 0x300

ID_VALUE = 0x494D4301
VERSION_VALUE = 0x00010000

STATUS_ENABLED = 1 << 0
STATUS_POOL_LOW = 1 << 1
STATUS_QUIET = 1 << 2

# Command bits
INIT = 0
POOL_ADD = 1
FLUSH = 2
REGION_COMMIT = 3
WALK = 4
PAGE_OP = 5
BASE_LOAD = 6
BASE_RETIRE = 7
COMMAND_NAMES = ["INIT", "POOL_ADD", "FLUSH", "REGION_COMMIT", "WALK", "PAGE_OP", "BASE_LOAD", "BASE_RETIRE"]

# Region modes
MODE_UNCOMPRESSED = 0
MODE_COMPRESSED = 1
MODE_ADAPTIVE = 2

# Page operation kinds
OP_PACK = 2
OP_UNPACK = 3
OP_REPACK = 4

# Counter indices
RD_LINES = 0
WR_LINES = 1
META_HIT = 2
META_MISS = 3
GROW = 4
UNPACK = 5
PACK = 6
REPACK = 7
FREE_CHUNKS = 8
POOL_CHUNKS = 9
RING_HEAD = 10
RING_TAIL = 11
DN_DROPPED = 12

# Error kinds, bit positions of ERR_STATUS
ERR_FG_READ = 0
ERR_FG_WRITE = 1
ERR_FILL = 2
ERR_CODE = 3
ERR_UNMATCHED = 4
ERR_MIG_READ = 5
ERR_MIG_WRITE = 6
ERR_WRITEBACK = 7
ERR_RING = 8


class CommandError(Exception):
    pass


class Registers:
    """APB register helpers: plain access, commands with completion bits, bring-up."""

    def __init__(self, env, seed=1):
        self.env = env
        self.apb = ApbMaster(apb_bus(env.dut), env.clock, seednum=seed)
        self.apb.log.setLevel("WARNING")
        self.apb.return_int = True
        self.lock = Lock()

    def hold_reset(self, asserted):
        """Reset with the block: abandon the access in flight and drive PSEL low until released."""
        apb = self.apb
        if asserted:
            # Tasks waiting on the abandoned access never resume, so the test ends them
            if apb._run_coroutine_obj is not None:
                apb._run_coroutine_obj.cancel()
                apb._run_coroutine_obj = None
            apb.clear()
            bus = apb.bus
            for name in ("psel", "penable", "pwrite", "paddr", "pwdata"):
                if hasattr(bus, name):
                    getattr(bus, name).value = 0
            self.lock = Lock()
        else:
            apb._restart()

    # The APB master hands a read's data to whichever reader looks first, so accesses from tasks running at once are taken one at a time.
    async def read(self, address, error_expected=False):
        async with self.lock:
            return await self.apb.read(address, error_expected=error_expected)

    async def probe(self, address, value=None, strobe=0xF):
        """Read a register, or write it when value is given with PSTRB strobe, where PSLVERR may come back.

        Returns (read data, PSLVERR) instead of raising as read() and write() do.
        """
        async with self.lock:
            bus = self.apb.bus
            clock = self.env.clock
            # The APB master drops PSEL one edge after its last access returns, so start half a cycle later
            await RisingEdge(clock)
            await FallingEdge(clock)
            bus.paddr.value = address
            bus.pwrite.value = 0 if value is None else 1
            bus.pwdata.value = 0 if value is None else value & 0xFFFFFFFF
            if hasattr(bus, "pstrb"):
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

    async def write(self, address, value, error_expected=False):
        async with self.lock:
            await self.apb.write(address, value & 0xFFFFFFFF, error_expected=error_expected)

    async def write_address(self, low_register, address):
        await self.write(low_register, address & 0xFFFFFFFF)
        await self.write(low_register + 4, (address >> 32) & 0xFF)

    async def counter(self, index):
        return await self.read(COUNTERS + 4 * index)

    async def start(self, bit):
        """Start a command without waiting, after clearing its sticky bits."""
        await self.write(CMD_DONE, 1 << bit)
        await self.write(CMD_ERROR, 1 << bit)
        await self.write(CMD, 1 << bit)

    async def wait(self, bit, timeout=200000, poll=16):
        """Wait for a command's CMD_DONE or CMD_ERROR bit. Returns True when done, False when refused or failed."""
        waited = 0
        while True:
            done = await self.read(CMD_DONE)
            error = await self.read(CMD_ERROR)
            if error >> bit & 1:
                return False
            if done >> bit & 1:
                return True
            if waited >= timeout:
                raise CommandError(f"{COMMAND_NAMES[bit]} not complete after {timeout} cycles")
            for _ in range(poll):
                await RisingEdge(self.env.clock)
            waited += poll + 4

    async def command(self, bit, timeout=200000, allow_refusal=False):
        await self.start(bit)
        completed = await self.wait(bit, timeout)
        if not completed and not allow_refusal:
            raise CommandError(f"{COMMAND_NAMES[bit]} refused or failed")
        return completed

    async def init(self, first, count, **options):
        await self.write(INIT_FIRST, first)
        await self.write(INIT_COUNT, count)
        return await self.command(INIT, **options)

    async def pool_add(self, base, count, **options):
        await self.write(POOL_BASE, base)
        await self.write(POOL_COUNT, count)
        return await self.command(POOL_ADD, **options)

    async def flush(self, **options):
        return await self.command(FLUSH, **options)

    async def page_op(self, page, kind, **options):
        await self.write(PAGE_OP_PAGE, page)
        await self.write(PAGE_OP_KIND, kind)
        return await self.command(PAGE_OP, **options)

    async def write_region(self, region, first, count, mode, base_index=0, base_enable=False):
        """Write one shadow region; REGION_COMMIT makes it active."""
        address = SHADOW_REGIONS + 16 * region
        await self.write(address, first)
        await self.write(address + 4, count)
        await self.write(address + 8, mode)
        await self.write(address + 12, (base_index & 0x3F) | (0x100 if base_enable else 0))

    async def read_region(self, region, active=True):
        """(first, count, mode, base index, base enable) of an active or shadow region."""
        address = (ACTIVE_REGIONS if active else SHADOW_REGIONS) + 16 * region
        first = await self.read(address)
        count = await self.read(address + 4)
        mode = await self.read(address + 8) & 0x3
        base = await self.read(address + 12)
        return first, count, mode, base & 0x3F, bool(base & 0x100)

    async def base_load(self, index, data, **options):
        await self.write(BASE_INDEX, index)
        for word in range(16):
            await self.write(BASE_DATA + 4 * word, int.from_bytes(data[4 * word:4 * word + 4], "little"))
        return await self.command(BASE_LOAD, **options)

    async def base_retire(self, index, **options):
        await self.write(BASE_INDEX, index)
        return await self.command(BASE_RETIRE, **options)

    async def set_enable(self, enable):
        await self.write(CTRL, 1 if enable else 0)

    async def error_status(self):
        """ERR_STATUS and the recorded address."""
        status = await self.read(ERR_STATUS)
        low = await self.read(ERR_ADDR_LO)
        high = await self.read(ERR_ADDR_HI)
        return status, high << 32 | low

    async def error_registers(self):
        """ERR_STATUS, the recorded address and ERR_COUNT (None when its read gets PSLVERR)."""
        status, address = await self.error_status()
        count, error = await self.probe(ERR_COUNT)
        return status, address, None if error else count

    async def clear_errors(self):
        await self.write(ERR_STATUS, 0x1FF)

    async def ring_state(self):
        """RING_HEAD, RING_TAIL, FREE_CHUNKS and POOL_CHUNKS."""
        return (
            await self.counter(RING_HEAD),
            await self.counter(RING_TAIL),
            await self.counter(FREE_CHUNKS),
            await self.counter(POOL_CHUNKS),
        )
