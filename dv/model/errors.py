# Error status, address and count registers

STATUS_BITS = 9
COUNT_LIMIT = (1 << 32) - 1

# What ERR_ADDR records for each kind: a DRAM address, a flat address or zero
RECORDS = {
    0: "dram",
    1: "flat",
    2: "dram",
    3: None,
    4: None,
    5: "flat",
    6: "flat",
    7: "dram",
    8: "dram",
}


class ErrorRegisters:
    """ERR_STATUS, ERR_ADDR and ERR_COUNT under a sequence of error reports.

    Reports are given in groups. Within a group the order in which they reach
    the registers is not known, so ERR_ADDR may hold the address of any report
    of the group that arrives while ERR_STATUS is 0.
    """

    def __init__(self):
        self.status = 0
        self.count = 0
        self.addresses = None

    def report(self, reports):
        """Take a group of (bit, address) reports; the address of kinds that record none is ignored."""
        reports = list(reports)
        if not reports:
            return
        if self.status == 0:
            self.addresses = {self.recorded(bit, address) for bit, address in reports}
        for bit, _ in reports:
            self.status |= 1 << bit
            self.count = min(self.count + 1, COUNT_LIMIT)

    @staticmethod
    def recorded(bit, address):
        return 0 if RECORDS[bit] is None else address & ((1 << 40) - 1)

    def write_status(self, value):
        """W1C write of ERR_STATUS; the recorded address stays until the next report into a clear status."""
        self.status &= ~value & ((1 << STATUS_BITS) - 1)

    def write_count(self, value):
        """A write sets the count, so writing 0 clears it."""
        self.count = value & COUNT_LIMIT

    def check(self, status, address, count):
        """Faults of the values read from the block."""
        faults = []
        if status != self.status:
            faults.append(f"ERR_STATUS {status:#05x}, expected {self.status:#05x}")
        if count is None:
            faults.append("ERR_COUNT read got PSLVERR")
        elif count != self.count:
            faults.append(f"ERR_COUNT {count}, expected {self.count}")
        if self.addresses is not None and address not in self.addresses:
            shown = ", ".join(f"{a:#x}" for a in sorted(self.addresses))
            faults.append(f"ERR_ADDR {address:#x}, expected {'one of ' if len(self.addresses) > 1 else ''}{shown}")
        return faults
