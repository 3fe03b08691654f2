# APB4 requester

from cocotb.triggers import Event


class ApbError(AssertionError):
    pass


class ApbDriver:
    """APB4 requester stepped by the cycle loop (setup, then access until PREADY)."""

    def __init__(self, dut, prefix):
        self.paddr = getattr(dut, prefix + "_paddr")
        self.psel = getattr(dut, prefix + "_psel")
        self.penable = getattr(dut, prefix + "_penable")
        self.pwrite = getattr(dut, prefix + "_pwrite")
        self.pwdata = getattr(dut, prefix + "_pwdata")
        self.pstrb = getattr(dut, prefix + "_pstrb")
        self.pprot = getattr(dut, prefix + "_pprot")
        self.pready = getattr(dut, prefix + "_pready")
        self.prdata = getattr(dut, prefix + "_prdata")
        self.pslverr = getattr(dut, prefix + "_pslverr")
        self.prefix = prefix
        self.last_start = None
        self.queue = []
        self.active = None
        self.phase = "idle"
        self.wait_cycles = 0
        self.max_wait = 64
        self.log = []
        self.on_done = None
        self.idle()

    def reset(self):
        self.queue.clear()
        self.active = None
        self.phase = "idle"
        self.idle()

    def idle(self):
        self.psel.value = 0
        self.penable.value = 0
        self.pwrite.value = 0
        self.paddr.value = 0
        self.pwdata.value = 0
        self.pstrb.value = 0
        self.pprot.value = 0

    async def write(self, addr, data, strb=0xF):
        return await self._access(True, addr, data, strb)

    async def read(self, addr):
        return await self._access(False, addr, 0, 0)

    async def _access(self, write, addr, data, strb):
        item = {"write": write, "addr": addr, "data": data, "strb": strb,
                "event": Event(), "rdata": None, "slverr": None}
        self.queue.append(item)
        await item["event"].wait()
        return item["rdata"], item["slverr"]

    def drive(self, cycle):
        if self.phase == "idle":
            if not self.queue:
                return
            self.active = self.queue.pop(0)
            item = self.active
            self.paddr.value = item["addr"]
            self.pwrite.value = int(item["write"])
            self.pwdata.value = item["data"]
            self.pstrb.value = item["strb"]
            self.psel.value = 1
            self.penable.value = 0
            self.phase = "setup"
            self.last_start = cycle
            item["start"] = cycle
        elif self.phase == "setup":
            self.penable.value = 1
            self.phase = "access"
            self.wait_cycles = 0
        elif self.phase == "done":
            self.idle()
            self.phase = "idle"
            self.drive(cycle)

    def sample(self, cycle):
        if self.phase != "access":
            return
        if int(self.pready.value):
            item = self.active
            item["rdata"] = self.prdata.value.to_unsigned()
            item["slverr"] = int(self.pslverr.value)
            item["cycle"] = cycle
            self.phase = "done"
            self.active = None
            if self.on_done:
                self.on_done(item)
            item["event"].set()
            return
        self.wait_cycles += 1
        if self.wait_cycles > self.max_wait:
            raise ApbError("APB access to 0x%04x got no PREADY in %d cycles" % (item_addr(self), self.max_wait))


def item_addr(driver):
    return driver.paddr.value.to_unsigned()
