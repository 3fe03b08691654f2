# Errors in stored read records

from . import tlp as T
from .ecc import request, stored_word
from .model import EVT_HDR_PARITY


# Read queue word of mkb_split
RQ_ADDRESS_LSB = 40
RQ_HEADER_LSB = 106
RQ_CHECK_LSB = 234
RQ_WIDTH = 266


def rq_header_bit(dw, bit):
    return RQ_HEADER_LSB + 32 * dw + bit


def rq_address_bit(bit):
    """Record bit of translated address bit 2 to 63."""
    return RQ_ADDRESS_LSB + bit - 2


def rq_check_bit(word, bit):
    return RQ_CHECK_LSB + 8 * word + bit


def rq_code_word(position):
    """Code word that holds a record bit or a check bit."""
    if position >= RQ_CHECK_LSB:
        return (position - RQ_CHECK_LSB) // 8
    return position // 64


def find_read_queue(env, index):
    """The RAM model of the read queue of one direction (u_split_a2b or u_split_b2a)."""
    name = "u_split_" + ("a2b", "b2a")[index]
    split = getattr(env.dut, name, None)
    env.check(split is not None, "no instance %s in mkb_top" % name)
    try:
        ram = split.u_read.u_queue
        ram._discover_all()
    except AttributeError:
        ram = None
    env.check(ram is not None and hasattr(ram, "inj_valid"),
              "no RAM model with an injection port at %s.u_read.u_queue, so a read record cannot be corrupted" % name)
    env.check(len(ram.wdata) == RQ_WIDTH, "%s is %d bits wide, expected %d" % (ram._path, len(ram.wdata), RQ_WIDTH))
    env.log.info("%s: read records in %s (%d words of %d bits)", name, ram._path, 1 << len(ram.inj_addr),
                 len(ram.inj_mask))
    return ram


def holds_read(word, raw):
    """Whether a read queue word carries header DW1 and DW2 of a read as received."""
    return all((word >> rq_header_bit(dw, 0)) & 0xFFFFFFFF == raw.dws[dw] for dw in (1, 2))


class ReadCorrupter:
    """Flips the given bits of a read's record as it is written into the read queue RAM."""

    def __init__(self, env, ram, raw, positions):
        self.env = env
        self.ram = ram
        self.raw = raw
        self.positions = positions
        self.mask = sum(1 << position for position in positions)
        self.done = None
        self.reads = []
        env.hooks.append(self._sample)

    def _sample(self, cycle):
        if self.done is not None and int(self.ram.re.value):
            self.reads.append((cycle, self.ram.raddr.value.to_unsigned()))

    def close(self):
        self.env.hooks.remove(self._sample)

    async def run(self, max_cycles):
        ram = self.ram
        for _ in range(max_cycles):
            await self.env.next_cycle()

            # Request the flip for the write due at the next edge
            if not int(ram.we.value):
                continue
            word = ram.wdata.value.to_unsigned()
            if not holds_read(word, self.raw):
                continue
            address = ram.waddr.value.to_unsigned()
            request(ram, address, self.mask)
            self.done = (self.env.cycle, address, word)
            words = sorted({rq_code_word(position) for position in self.positions})
            self.env.log.info("flipping bits %s (code words %s) of %s word %d in cycle %d", self.positions, words,
                              ram._path, address, self.env.cycle)

            # Check the stored word
            await self.env.cycles(2)
            stored = stored_word(ram, address)
            if stored is not None and stored != word ^ self.mask:
                self.env.fail("%s word %d holds %#x after the flip, expected %#x" % (
                    ram._path, address, stored, word ^ self.mask))
            return self.done
        return None

    def read_after_write(self):
        """Cycles in which the corrupted word was read after it was written."""
        if self.done is None:
            return []
        cycle, address, _ = self.done
        return [seen for seen, word in self.reads if word == address and seen > cycle]


def open_read(env, raw):
    for read in env.model.reads.open_reads:
        if read.raw is raw:
            return read
    return None


def expect_lost_read(env, raw, event, logged):
    """Predict a read that is discarded before any sub-request leaves and gets no completion.

    The event counts once on the side where the read entered, and the error logs take its header only when
    logged.
    """
    model = env.model
    read = open_read(env, raw)
    env.check(read is not None, "the model holds no open read for %r" % raw)
    board = env.scoreboard
    for sub in read.subs:
        if sub in board.requests[1 - read.index]:
            board.requests[1 - read.index].remove(sub)
        sub.state = "failed"
        sub.optional = True
        sub.fail_status = T.CPL_CA
        sub.data = {}
        sub.poison = []
    model.event(read.index, event)

    # The log may hold the header as stored, so it is not predicted until it is cleared
    if logged:
        model.log_open[read.index] = True
    model.reads.finish(read)
    return read


# Non-posted queue word of mkb_order
NP_HEADER_BITS = 128
NP_PARITY_LSB = 128
NP_TAG_COPY_LSB = 132
NP_TAG_COPY_PARITY = 140
NP_TAG_LSB = 40


def find_np_queue(env, egress):
    """The RAM model of the non-posted queue of one egress side (u_order_a or u_order_b)."""
    name = "u_order_" + "ab"[egress]
    order = getattr(env.dut, name, None)
    env.check(order is not None, "no instance %s in mkb_top" % name)
    ram = None
    try:
        ram = order.u_np.u_ram
        ram._discover_all()
    except AttributeError:
        ram = None
    env.check(ram is not None and hasattr(ram, "inj_valid"),
              "no RAM model with an injection port at %s.u_np.u_ram, so a queued sub-request cannot be corrupted" % name)
    env.log.info("side %s: non-posted queue in %s (%d words of %d bits)", "ab"[egress], ram._path,
                 1 << len(ram.inj_addr), len(ram.inj_mask))
    return ram


def np_header(word):
    return [(word >> (32 * k)) & 0xFFFFFFFF for k in range(4)]


def holds_sub_request(word, sub):
    """Whether a queue word carries the header the model predicts for a sub-request, whatever its tag."""
    header = np_header(word)
    want = list(sub.dws)
    header[1] &= ~0xFF00
    return header[:len(want)] == want


class SubRequestCorrupter:
    """Flips bits of one sub-request's record as it is written into the non-posted queue RAM.

    choose(tag) returns the mask to flip, given the egress tag the record carries.
    """

    def __init__(self, env, ram, sub, choose):
        self.env = env
        self.ram = ram
        self.sub = sub
        self.choose = choose
        self.done = None
        self.tag = None
        self.mask = None
        self.reads = []
        env.hooks.append(self._sample)

    def _sample(self, cycle):
        if self.done is not None and int(self.ram.re.value):
            self.reads.append((cycle, self.ram.raddr.value.to_unsigned()))

    def close(self):
        self.env.hooks.remove(self._sample)

    async def run(self, max_cycles):
        ram = self.ram
        for _ in range(max_cycles):
            await self.env.next_cycle()

            # Request the flip for the write due at the next edge
            if not int(ram.we.value):
                continue
            word = ram.wdata.value.to_unsigned()
            if not holds_sub_request(word, self.sub):
                continue
            address = ram.waddr.value.to_unsigned()
            self.tag = (word >> NP_TAG_LSB) & 0xFF
            self.mask = self.choose(self.tag)
            request(ram, address, self.mask)
            self.done = (self.env.cycle, address, word)
            self.env.log.info("flipping mask %#x of %s word %d (%r, tag %d) in cycle %d", self.mask, ram._path,
                              address, self.sub, self.tag, self.env.cycle)
            await self.env.cycles(2)
            stored = stored_word(ram, address)
            if stored is not None and stored != word ^ self.mask:
                self.env.fail("%s word %d holds %#x after the flip, expected %#x" % (
                    ram._path, address, stored, word ^ self.mask))
            return self.done
        return None

    def read_after_write(self):
        if self.done is None:
            return []
        cycle, address, _ = self.done
        return [seen for seen, word in self.reads if word == address and seen > cycle]


def expect_dropped_subs(env, subs, answered=True):
    """Predict sub-requests discarded for header parity in the egress queue.

    None of them may leave. HDR_PARITY counts once on the ingress side of their read. When answered, the tracker
    fails them at once and the read is answered in its direction's mode; otherwise the read is left to its timeout.
    """
    model = env.model
    board = env.scoreboard
    read = subs[0].read
    for sub in subs:
        if sub in board.requests[1 - read.index]:
            board.requests[1 - read.index].remove(sub)
        sub.optional = True
        if answered:
            sub.state = "failed"
            sub.fail_status = T.CPL_CA
            sub.data = {}
            sub.poison = []
    model.event(read.index, EVT_HDR_PARITY)
    model.log_open[read.index] = True
    if not answered:
        return read

    # The drop fails the tags at once, so the answer comes before the read's timeout could give it
    queue = board.local[read.index]
    before = len(queue)
    model.reads.advance(read)
    for item in queue[before:]:
        item.deadline = read.cycle + model.reads.timeout_cycles()
    return read
