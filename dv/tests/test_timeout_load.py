# Timed-out read under a full completion load

import collections

import cocotb

from tb import tlp as T
from tb.bringup import finish, ALLOWED_RIDS, BAR2_BASE, XLAT2
from tb.contain import check_completion_set, completion_set_done, contain_setup, end_after_quarantine
from tb.env import Env
from tb.peer import HeldPeer
from tb.readmodel import answer_window, ALL_ONES, CYCLES_PER_US

TIMEOUT_US = 10
QUARANTINE_US = 1
MPS = (128, 256)
PEER_MRRS = 512
READ_BYTES = 256
FIRST_READS = 250
FIRST_DELAY = 3 * CYCLES_PER_US
LOAD_US = 20
LOAD_OUTSTANDING = 240
LOAD_DELAY = (0, 60)
# Keep the load reads below the silent read's address
SILENT_OFFSET = 0xF0000
LOAD_SLOTS = SILENT_OFFSET // READ_BYTES
FIRST_TAG = 0x40
LATE_CYCLES = 8 * CYCLES_PER_US


class Requester:
    """Host a's reads of 256 bytes, each under a requester ID and tag that no open read holds.

    The completions of every read are collected as they leave on a, and a finished set frees its ID and tag. The
    first completion of the read named silent is judged against the timeout window as it leaves.
    """

    def __init__(self, env):
        self.env = env
        self.free = collections.deque((rid, tag) for tag in range(FIRST_TAG, 0x100) for rid in ALLOWED_RIDS[:3])
        self.open = {}
        self.load_open = 0
        self.answered = 0
        self.silent = None
        self.silent_answer = None
        original = env.a.tx.on_tlp

        def hook(raw):
            if raw.type == T.TYPE_CPL:
                self.completion(raw)
            original(raw)
        env.a.tx.on_tlp = hook

    def send(self, offset, load=False):
        rid, tag = self.free.popleft()
        raw = self.env.a.inject(T.mem_read(BAR2_BASE[0] + offset, READ_BYTES, rid=rid, tag=tag))
        raw.load = load
        self.open[(rid, tag)] = (raw, [])
        self.load_open += load
        return raw

    def completion(self, cpl):
        fields = T.parse(cpl.dws)
        key = (fields["rid"], fields["tag"])
        if key not in self.open:
            return
        raw, completions = self.open[key]
        if raw is self.silent and not completions:
            self.judge(raw, cpl)
        completions.append(cpl)
        if not completion_set_done(raw, completions):
            return

        # Check the finished set and free its ID and tag
        check_completion_set(self.env, raw, completions, "read of host a")
        del self.open[key]
        self.free.append(key)
        self.load_open -= raw.load
        self.answered += 1

    def judge(self, raw, cpl):
        start, stop = answer_window(raw.first_beat_cycle, TIMEOUT_US)
        self.silent_answer = cpl.first_beat_cycle
        delay = cpl.first_beat_cycle - raw.first_beat_cycle
        self.env.log.info("MEASURED timed-out read under load, %s: first answer beat %d cycles after its first "
                          "ingress beat (window %d to %d)", mode_name(self.env.model.cpl_mode),
                          delay, start - raw.first_beat_cycle, stop - raw.first_beat_cycle)
        fields = T.parse(cpl.dws)
        if self.env.model.cpl_mode & 1:
            shown = fields["status"] == T.CPL_SC and cpl.payload() and all(value == ALL_ONES for value in cpl.payload())
        else:
            shown = fields["status"] == T.CPL_CA
        self.env.check(shown, "timed-out read %r answered with %r, expected %s" % (
            raw, cpl, "all-ones data" if self.env.model.cpl_mode & 1 else "a completer abort"))
        self.env.check(start <= cpl.first_beat_cycle <= stop, "timed-out read %r answered %d cycles after its "
                       "first ingress beat, outside %d to %d" % (raw, delay, start - raw.first_beat_cycle,
                                                                 stop - raw.first_beat_cycle))


def mode_name(mode):
    return "all-ones mode" if mode & 1 else "completer-abort mode"


async def timeout_load(dut, mode):
    """One unanswered read among reads that keep a's link full of completions, answered within its window."""
    env = Env(dut, watchdog=60000)
    await contain_setup(env, mps=MPS, mrrs=PEER_MRRS, timeout_us=TIMEOUT_US, quarantine_us=QUARANTINE_US, mode=mode)
    silent_address = XLAT2[0] + SILENT_OFFSET
    peer = HeldPeer(env, env.b, hold=lambda raw: T.parse(raw.dws)["address"] == silent_address,
                    delay=(FIRST_DELAY, FIRST_DELAY), mps=MPS[1])
    requester = Requester(env)

    # Fill the tags with reads that b answers after 3 us
    env.log.info("%d reads of %d bytes toward b, answered %d cycles after they leave, %s", FIRST_READS, READ_BYTES,
                 FIRST_DELAY, mode_name(mode))
    for number in range(FIRST_READS):
        requester.send(READ_BYTES * number)
    await env.wait_for(lambda: len(peer.seen) == FIRST_READS, 4000, "%d sub-requests on b" % FIRST_READS)

    # Send the read that b never answers, then keep 240 reads open for 20 us
    requester.silent = requester.send(SILENT_OFFSET)
    peer.delay = LOAD_DELAY
    env.log.info("silent read sent in cycle %d, then up to %d reads open for %d us, answered within %d cycles",
                 env.cycle, LOAD_OUTSTANDING, LOAD_US, LOAD_DELAY[1])
    end = env.cycle + LOAD_US * CYCLES_PER_US
    slot = 0
    while env.cycle < end:
        while requester.load_open < LOAD_OUTSTANDING:
            requester.send(READ_BYTES * (slot % LOAD_SLOTS), load=True)
            slot += 1
        await env.next_cycle()
    env.log.info("load ended in cycle %d after %d reads, %d answered", env.cycle, slot, requester.answered)

    # Wait for the silent read's answer and every other one
    await env.wait_for(lambda: requester.silent_answer is not None, LATE_CYCLES,
                       "the answer of the silent read %r" % requester.silent)
    await env.wait_for(lambda: not requester.open, LATE_CYCLES, "the answers of every read")

    # Check that every tag and credit returns once the silent tag leaves quarantine
    await end_after_quarantine(env, peer, QUARANTINE_US, timeouts=1)
    await finish(env)


@cocotb.test()
async def test_timeout_load_abort(dut):
    """A read that b never answers gets its completer abort within 2 us of its timeout while a's link is full."""
    await timeout_load(dut, mode=0)


@cocotb.test()
async def test_timeout_load_all_ones(dut):
    """A read that b never answers gets its all-ones data within 2 us of its timeout while a's link is full."""
    await timeout_load(dut, mode=1)
