# Root complex shim for one side

import logging
import os
import random

import cocotb
from cocotb.queue import Queue
from cocotb.triggers import Event
from cocotbext.pcie.core import RootComplex
from cocotbext.pcie.core.port import SimPort
from cocotbext.pcie.core.tlp import Tlp, TlpType

from .apb import ApbDriver
from .stream import RxDriver, TxCollector, TxFraming, TxHandshake, need, HDR_MOD, DATA_MOD
from .tlp import RawTlp, bytes_to_dws, dws_to_bytes, parse, TYPE_CPL, TYPE_MEM, CPL_SC

# Largest credit count a partner may hold per type (PH, PD, NPH, NPD)
HELD_MAX = (63, 992, 32, 64)

# Tags below this value belong to the root complex model; raw stimulus uses the rest.
RC_TAG_LIMIT = 64

# Cycles after the last ingress end or link-down of the other side in which a cut-through write may still gap
CUT_THROUGH_GRACE = 64


class DutPort(SimPort):
    """Far end of a root port whose link is the DUT's receive and transmit streams."""

    def __init__(self, side, fc_init):
        super().__init__(fc_init=[fc_init] + [[0] * 6] * 7)
        self.side = side
        self.rx_handler = side.from_rc


class Side:
    """One side of the bridge with its root complex, stream drivers, credits, link and APB port.

    egress_filter: None or callable(raw) -> bool. A TLP that leaves here and passes it goes to egress_taken.
    cpl_delay: None or (min, max) cycles by which each root complex completion is held, in order per tag.
    cpl_split_rcb: None, 64 or 128. Successful root complex completions are cut at every such boundary.
    host_memory: (address, MemoryRegion) pairs that each new root complex of this side serves.
    """

    def __init__(self, env, name):
        self.env = env
        self.name = name
        self.log = logging.getLogger("cocotb.tb.side_" + name)
        dut = env.dut
        prefix_rx = "s_rx_%s_" % name
        prefix_tx = "m_tx_%s_" % name
        self.rx_sig = {k: getattr(dut, prefix_rx + k) for k in ("data", "valid", "ready", "sop", "eop", "last_dw", "nullify")}
        self.tx_sig = {k: getattr(dut, prefix_tx + k) for k in ("data", "valid", "ready", "sop", "eop", "last_dw", "nullify")}
        self.fc_sig = [getattr(dut, "s_fc_%s_%s" % (name, t)) for t in ("ph", "pd", "nph", "npd", "cplh", "cpld")]
        self.fc_inf = getattr(dut, "s_fc_%s_inf" % name)
        self.ret_sig = [getattr(dut, "m_rxfc_%s_%s_ret" % (name, t)) for t in ("ph", "pd", "nph", "npd")]
        self.init_sig = [getattr(dut, "m_rxfc_%s_init_%s" % (name, t)) for t in ("ph", "pd", "nph", "npd", "cplh", "cpld")]
        self.init_valid_sig = getattr(dut, "m_rxfc_%s_init_valid" % name)
        self.link_sig = getattr(dut, "link_up_%s" % name)
        self.hot_reset_sig = getattr(dut, "hot_reset_%s" % name)
        self.apb = ApbDriver(dut, "s_apb_%s" % name)

        self.rx = RxDriver("rx_" + name)
        self.tx = TxCollector("tx_" + name)
        self.framing = TxFraming("tx_" + name, lambda message: self.env.fail(message))
        self.link = False
        self.link_driven = False
        self.link_up_cycle = None
        self.link_down_cycle = None
        self.low_run = 0
        self.hot_reset_pending = False
        self.hot_going = False
        self.down_noted = False
        self.down_at = None
        self.drop_pending = False
        self.on_link_up = None
        self.down_egress = []
        self.init_values = None
        self.init_cycle = None
        self.init_valid = False
        self.returned = [0] * 4
        self.ret_trace = []
        self.tx_fc_init = [64, 1024, 32, 256, 0, 0]
        self.tx_fc_inf = (False, False, False, False, True, True)

        self.rc = None
        self.rc_mps = None
        self.root_port = None
        self.port = None
        self.rc_debt = [0] * 4
        self.deliver_queue = Queue()
        self.tx_beats = 0
        self.rx_idle_value = True

        # Test hooks
        self.egress_filter = None
        self.egress_taken = Queue()
        self.cpl_delay = None
        self.cpl_split_rcb = None
        self.host_memory = []
        self.delayed = []
        self.delay_sequence = 0
        self.tag_release = {}
        self.zero_length_reads = set()
        self.handshake = None
        self.credit_watch = None
        self.down_ready = 1
        if os.environ.get("MKB_PORT_MONITOR") == "1":
            self.watch_ports()
        cocotb.start_soon(self._deliver())

    def watch_ports(self):
        """Check the transmit handshake and the receive credit returns of this side in every cycle."""
        self.log.info("side %s: transmit handshake and receive credit checks on", self.name)
        self.handshake = TxHandshake("tx_" + self.name, lambda message: self.env.fail(message), self.gap_allowed)
        self.credit_watch = CreditWatch(self)

    def gap_allowed(self, cycle):
        other = self.env.sides["b" if self.name == "a" else "a"]
        if other.rx.mid_tlp():
            return True
        recent = [value for value in (other.rx.end_cycle, other.link_down_cycle) if value is not None]
        return bool(recent) and cycle - max(recent) <= CUT_THROUGH_GRACE

    # Signal idle values
    def reset_inputs(self):
        for key in ("data", "valid", "sop", "eop", "last_dw", "nullify"):
            self.rx_sig[key].value = 0
        self.tx_sig["ready"].value = 0
        for sig in self.fc_sig:
            sig.value = 0
        self.fc_inf.value = 0
        self.link_sig.value = 0
        self.hot_reset_sig.value = 0

    # Root complex
    def attach_rc(self, max_payload_size=2):
        """Give this side a root complex model once its link comes up."""
        self.rc_mps = max_payload_size

    def _make_rc(self):
        # The root port starts flow-control initialization at once, so it is built and
        # connected only when the DUT's advertisement is known.
        self.rc = RootComplex()
        self.rc.max_payload_size = self.rc_mps
        self.root_port = self.rc.make_port()
        self.port = DutPort(self, self.init_values)
        self.root_port.connect(self.port)
        for address, region in self.host_memory:
            # Host memory below 2 GiB lies inside the root complex's own allocation pool.
            pool = self.rc.mem_pool
            if address + region.size <= pool.size:
                pool.register_region(region, address)
            else:
                self.rc.mem_address_space.register_region(region, address)

    async def _deliver(self):
        while True:
            raw = await self.deliver_queue.get()
            if self.port is None:
                continue
            tlp = Tlp.unpack(dws_to_bytes(raw.dws))
            await self.port.send(tlp)

    async def from_rc(self, tlp):
        raw = RawTlp(bytes_to_dws(tlp.pack()), origin="rc")
        if raw.type != TYPE_CPL:
            self.check_partner_credits(raw)
            self.rx.queue.append(raw)
            return
        # The root complex model gives a zero-length read Lower Address bits 11 where PCIe wants 00.
        fields = parse(raw.dws)
        key = (fields["rid"], fields["tag"])
        if key in self.zero_length_reads:
            self.zero_length_reads.discard(key)
            raw.dws[2] &= ~3
        parts = [raw]
        if self.cpl_split_rcb:
            parts = cut_completion(raw, self.cpl_split_rcb)
        if not self.cpl_delay:
            self.rx.queue.extend(parts)
            return

        # Hold each completion back, never ahead of an earlier one of its tag
        cycle = getattr(self.env, "cycle", 0)
        for part in parts:
            release = max(cycle + random.randint(*self.cpl_delay), self.tag_release.get(key, 0))
            self.tag_release[key] = release
            self.delay_sequence += 1
            self.delayed.append((release, self.delay_sequence, part))
        self.delayed.sort(key=lambda item: item[:2])

    def release_delayed(self, cycle):
        while self.delayed and self.delayed[0][0] <= cycle:
            self.rx.queue.append(self.delayed.pop(0)[2])

    def check_partner_credits(self, raw):
        """The root complex may send a TLP only within what the DUT has advertised and returned."""
        hidx, didx, units = need(raw)
        if hidx >= 4:
            return
        for index, amount, modulus in ((hidx, 1, HDR_MOD), (didx, units, DATA_MOD)):
            if not amount or self.rx.infinite[index]:
                continue
            pending = self.rx.consumed[index] + amount
            for queued in self.rx.queue:
                qh, qd, qunits = need(queued)
                pending += 1 if qh == index else (qunits if qd == index else 0)
            if (self.rx.limit[index] - pending) % modulus > modulus // 2:
                self.env.fail("%s: root complex sent %r beyond the advertised %s credits" % (
                    self.name, raw, ("PH", "PD", "NPH", "NPD")[index]))

    async def send_via_rc(self, raw):
        """Send a raw TLP out of the root port, metered by its own flow control."""
        await self.root_port.downstream_port.send(Tlp.unpack(dws_to_bytes(raw.dws)))

    async def rc_read(self, address, length, tc=0, attr=0, timeout_us=200):
        """Read through the bridge with a tag of the root complex; return the completions it collected."""
        rc = self.rc
        request = Tlp()
        request.fmt_type = TlpType.MEM_READ_64 if address >> 32 else TlpType.MEM_READ
        request.requester_id = rc.pcie_id
        request.tc = tc
        request.attr = attr
        request.set_addr_be(address, max(length, 1))
        if length == 0:
            request.first_be = 0
        request.tag = await rc.alloc_tag()
        await self.root_port.downstream_port.send(request)

        # Collect completions until the last byte or a failure
        completions = []
        while True:
            cpl = await rc.recv_cpl(request.tag, timeout_us, "us")
            if cpl is None:
                break
            completions.append(cpl)
            if cpl.status != 0 or cpl.byte_count <= cpl.length * 4 - (cpl.lower_address & 3):
                break
        rc.release_tag(request.tag)
        return completions

    def inject(self, raw):
        """Queue a raw TLP that bypasses the root complex model."""
        if self.port is not None:
            hidx, didx, units = need(raw)
            if hidx < 4:
                self.rc_debt[hidx] += 1
                self.rc_debt[didx] += units
        self.rx.queue.append(raw)
        return raw

    # Link control
    def sample_init(self):
        values = [sig.value.to_unsigned() for sig in self.init_sig]
        return values

    async def link_up(self, max_cycles=2000):
        env = self.env
        for _ in range(max_cycles):
            if not self.link and self.init_valid:
                break
            await env.next_cycle()
        else:
            env.fail("%s: m_rxfc_init_valid stayed low for %d cycles" % (self.name, max_cycles))
        self.complete_init(self.last_init)
        await env.next_cycle()

    async def link_up_after(self, sample_after, hold, max_cycles=2000):
        """Take the advertisement sample_after cycles after init_valid rises, and raise link_up hold cycles later.

        Both counts are taken at the ports, so hold 0 samples in the last cycle before link_up_x is high. The first
        cycle with link_up_x low is skipped, because init_valid may fall only in the cycle after a down.
        """
        env = self.env
        plan = {"down": 0, "rise": None, "done": Event()}

        def step(cycle):
            if self.link_driven:
                plan["down"] = 0
                return
            plan["down"] += 1
            valid = int(self.init_valid_sig.value)
            if plan["rise"] is None:
                if valid and plan["down"] > 1:
                    plan["rise"] = cycle
                else:
                    return
            if cycle == plan["rise"] + sample_after:
                if not valid:
                    env.fail("%s: m_rxfc_init_valid low in cycle %d, %d cycles after it rose, when the partner "
                             "samples" % (self.name, cycle, sample_after))
                plan["values"] = self.sample_init()
                self.init_cycle = cycle
            if cycle == plan["rise"] + sample_after + hold:
                env.hooks.remove(step)
                self.complete_init(plan["values"])
                plan["done"].set()
        env.hooks.append(step)
        for _ in range(max_cycles + sample_after + hold):
            if plan["done"].is_set():
                break
            await env.next_cycle()
        else:
            env.fail("%s: no flow-control initialization within %d cycles" % (self.name, max_cycles))
        await env.next_cycle()

    def complete_init(self, values):
        self.init_values = list(values)
        self.rx.reset_credits(self.init_values)
        self.tx.link_up(self.tx_fc_init, self.tx_fc_inf)
        self.returned = [0] * 4
        self.rc_debt = [0] * 4
        for raw in self.rx.queue:
            if raw.origin != "rc":
                hidx, didx, units = need(raw)
                if hidx < 4:
                    self.rc_debt[hidx] += 1
                    self.rc_debt[didx] += units
        self.link = True
        self.down_noted = False
        self.down_at = None
        if self.credit_watch is not None:
            self.credit_watch.link_up(self.init_values)
        if self.rc_mps is not None:
            self._make_rc()
        if self.on_link_up is not None:
            self.on_link_up()

    def watch_advertisement(self):
        """Record every change of m_rxfc_init_* and every fall of init_valid while link_up_x is low, from the first
        cycle init_valid is high after the first cycle of the down; return the list of (cycle, text) faults.

        A hot_reset_x pulse starts a new down.
        """
        faults = []
        state = {"down": 0, "values": None}

        def watch(cycle):
            if self.link_driven or int(self.hot_reset_sig.value):
                state["down"] = 0
                state["values"] = None
                return
            state["down"] += 1
            valid = int(self.init_valid_sig.value)
            values = self.sample_init()
            held = state["values"]
            if held is None:
                if valid and state["down"] > 1:
                    state["values"] = values
                return
            if not valid:
                faults.append((cycle, "init_valid fell with the advertisement at %s" % held[:4]))
                state["values"] = None
            elif values != held:
                faults.append((cycle, "advertisement moved from %s to %s" % (held[:4], values[:4])))
                state["values"] = values
        self.env.hooks.append(watch)
        return faults

    def link_down(self):
        """Drop link_up from the next cycle; the TLP in mid-reception and the queued stimulus are lost with it.

        The beats of this cycle were driven with the link up, so the bridge may still take them. The containment
        therefore waits for this cycle's sample, and the TLP returned is the one cut off as far as known now.
        """
        partial = None if self.down_noted else self.partial()
        self.link_down_cycle = getattr(self.env, "cycle", 0)
        self.drop_pending = True
        if self.down_at is None or self.down_at > self.link_down_cycle:
            self.down_at = self.link_down_cycle
        if getattr(self.env, "in_reset", True):
            self._take_down()
        return partial

    def hot_reset(self):
        """Pulse hot_reset in the next cycle. The side is down from the cycle after the pulse."""
        self.hot_reset_pending = True
        self.hot_going = True
        if self.down_at is None:
            self.down_at = getattr(self.env, "cycle", 0) + 1
        return None if self.down_noted else self.partial()

    def partial(self):
        """The TLP whose header went in and whose end did not."""
        rx = self.rx
        found = None
        for raw in [rx.current] + (list(rx.beat[5]) + [rx.beat[6]] if rx.beat else []):
            if raw is not None and getattr(raw, "header_accepted", False) and raw.done_cycle is None:
                found = raw
        return found

    def _take_down(self):
        """Containment once the last cycle before the side is down has been sampled."""
        self.down_at = None
        if not self.down_noted:
            self._going_down()
        if self.drop_pending:
            self.drop_pending = False
            self.link = False
            self.delayed.clear()
            self.tag_release.clear()
            self.port = None
            self.rc = None
            self.root_port = None

    def _going_down(self):
        partial = None
        if self.link and hasattr(self.env, "model"):
            partial = self.rx.abandon()
            self.tx.current = None
            self.env.fcov.going_down("ab".index(self.name), self.hot_going)
            self.env.model.side_down("ab".index(self.name), partial)
            self.down_noted = True
        self.hot_going = False
        return partial

    # Per-cycle drive and sample
    def drive(self, cycle):
        rx = self.rx_sig
        if self.delayed:
            self.release_delayed(cycle)
        beat = self.rx.build(cycle) if (self.link and self.env.in_reset is False) else None
        if beat is None:
            if not self.rx_idle_value:
                rx["valid"].value = 0
                rx["sop"].value = 0
                rx["eop"].value = 0
                self.rx_idle_value = True
        else:
            data, sop, eop, last, nullify, placed, current = beat
            rx["data"].value = data
            rx["sop"].value = sop
            rx["eop"].value = eop
            rx["last_dw"].value = last
            rx["nullify"].value = nullify
            rx["valid"].value = 1
            self.rx_idle_value = False
        self.tx_sig["ready"].value = self.tx.ready() if self.link else self.down_ready
        if self.link:
            for sig, value in zip(self.fc_sig, self.tx.limit):
                sig.value = value
            self.fc_inf.value = self.tx.inf_bits()
        self.link_sig.value = int(self.link)
        if self.link and not self.link_driven:
            self.link_up_cycle = cycle
        self.link_driven = self.link
        self.hot_reset_sig.value = int(self.hot_reset_pending)
        self.hot_reset_pending = False
        if not self.env.in_reset:
            self.apb.drive(cycle)

    def sample(self, cycle):
        rx = self.rx_sig
        if self.rx.beat is not None and not self.rx_idle_value and int(rx["ready"].value):
            self.env.fcov.rx_beat("ab".index(self.name), self.rx.beat)
            if self.credit_watch is not None:
                self.credit_watch.accept(self.rx.beat)
            self.rx.accepted_beat(cycle)
        tx = self.tx_sig
        framed = True
        if self.env.in_reset:
            self.framing.reset()
            if self.handshake is not None:
                self.handshake.reset()
        else:
            valid = int(tx["valid"].value)
            sop = tx["sop"].value.to_unsigned() if valid else 0
            eop = tx["eop"].value.to_unsigned() if valid else 0
            framed = self.framing.sample(cycle, int(self.link_sig.value), int(self.hot_reset_sig.value), valid,
                                         int(tx["ready"].value), sop, eop,
                                         tx["nullify"].value.to_unsigned() if eop else 0,
                                         tx["data"].value.to_unsigned() if sop else 0)
            if self.handshake is not None:
                self.handshake.sample(cycle, int(self.link_sig.value), int(self.hot_reset_sig.value), valid,
                                      int(tx["ready"].value), sop, eop,
                                      tx["last_dw"].value.to_unsigned() if valid else 0,
                                      tx["nullify"].value.to_unsigned() if valid else 0,
                                      tx["data"].value.to_unsigned() if valid else 0)
        # Judge a transmit beat by the link_up level driven in its cycle, because a relink may already have set
        # the link flag for the next cycle while this cycle still had link_up low
        if not self.env.in_reset and (self.down_noted or not self.link or not self.link_driven) and \
                int(tx["valid"].value):
            self.down_egress.append(cycle)
        elif not self.env.in_reset and int(tx["valid"].value) and int(tx["ready"].value) and framed:
            self.tx_beats += 1
            self.tx.beat(tx["data"].value.to_unsigned(), tx["sop"].value.to_unsigned(),
                         tx["eop"].value.to_unsigned(), tx["last_dw"].value.to_unsigned(),
                         tx["nullify"].value.to_unsigned(), cycle)
        if self.link:
            self.low_run = 0
            for index, sig in enumerate(self.ret_sig):
                amount = sig.value.to_unsigned()
                if amount:
                    self.credit_return(index, amount, cycle)
        else:
            if self.credit_watch is not None and not self.env.in_reset:
                self.credit_watch.while_down([sig.value.to_unsigned() for sig in self.ret_sig], cycle)
            # Skip the first cycle of a down, in which init_valid still shows the last link
            self.low_run = self.low_run + 1 if not self.link_driven else 0
            self.init_valid = bool(int(self.init_valid_sig.value)) and self.low_run > 1
            self.last_init = self.sample_init()
        self.apb.sample(cycle)
        if self.down_at is not None and cycle >= self.down_at:
            self._take_down()

    def credit_return(self, index, amount, cycle):
        if self.credit_watch is not None:
            self.credit_watch.returned(index, amount, cycle)
        self.returned[index] += amount
        self.rx.add_return(index, amount)
        modulus = HDR_MOD if index % 2 == 0 else DATA_MOD
        held = (self.rx.limit[index] - self.rx.consumed[index]) % modulus
        if held > HELD_MAX[index]:
            self.env.fail("%s: %s returned beyond the maximum (partner holds %d, maximum %d)" % (
                self.name, ("PH", "PD", "NPH", "NPD")[index], held, HELD_MAX[index]))
        self.ret_trace.append((cycle, index, amount))
        if self.port is None:
            return
        paid = min(self.rc_debt[index], amount)
        self.rc_debt[index] -= paid
        amount -= paid
        if amount:
            fc = self.port.fc_state[0]
            state = (fc.ph, fc.pd, fc.nph, fc.npd)[index]
            state.rx_release_fc(amount)
            if index < 2:
                fc.next_fc_p_tx = 0
            else:
                fc.next_fc_np_tx = 0
            self.port.start_fc_update_timer()

    def deliver_to_rc(self, raw):
        if self.egress_filter is not None and self.egress_filter(raw):
            self.egress_taken.put_nowait(raw)
            return
        if self.port is None or raw.nullify:
            return

        # Completions of the root complex's own tags, and reads for its memory
        if raw.type == TYPE_CPL and parse(raw.dws)["tag"] < RC_TAG_LIMIT:
            self.deliver_queue.put_nowait(raw)
        elif raw.type == TYPE_MEM and not raw.has_data:
            fields = parse(raw.dws)
            if fields["length"] == 1 and fields["first_be"] == 0:
                self.zero_length_reads.add((fields["rid"], fields["tag"]))
            self.deliver_queue.put_nowait(raw)

    def outstanding_credits(self):
        """Credits consumed on this side's receive stream and not yet returned."""
        out = []
        for index, modulus in enumerate((HDR_MOD, DATA_MOD, HDR_MOD, DATA_MOD)):
            held = (self.rx.limit[index] - self.rx.consumed[index]) % modulus
            out.append(HELD_MAX[index] - held)
        return out


class CreditWatch:
    """Receive credit returns of one side against what its partner spent on the current link.

    A TLP is charged when its header beat is accepted, not when the shim offers it, and a nullified TLP is given back
    at its end. Over a link the returns of a type may never exceed the charge plus the room between the
    advertisement and the type's maximum, because old-link credits come back only up to that room.
    """

    def __init__(self, side):
        self.side = side
        self.init = None
        self.spent = [0] * 4
        self.back = [0] * 4
        self.checked = 0
        self.down_returns = 0
        self.down_trace = []

    def link_up(self, values):
        self.init = list(values[:4])
        self.spent = [0] * 4
        self.back = [0] * 4

    def charge(self, raw, sign):
        hidx, didx, units = need(raw)
        if hidx >= 4:
            return
        infinite = self.side.rx.infinite
        if not infinite[hidx]:
            self.spent[hidx] += sign
        if units and not infinite[didx]:
            self.spent[didx] += sign * units

    def accept(self, beat):
        placed, current = beat[5], beat[6]
        for raw in list(placed) + [current]:
            if raw is not None and not getattr(raw, "header_accepted", False):
                self.charge(raw, 1)
        for raw in placed:
            if raw.nullify:
                self.charge(raw, -1)

    def returned(self, index, amount, cycle):
        self.back[index] += amount
        self.checked += 1
        if self.init is None:
            return
        room = self.spent[index] + HELD_MAX[index] - self.init[index]
        if self.back[index] > room:
            self.side.env.fail("%s: %s returns reach %d in cycle %d, but the partner spent %d on this link after an "
                               "advertisement of %d (maximum %d)" % (
                                   self.side.name, ("PH", "PD", "NPH", "NPD")[index], self.back[index], cycle,
                                   self.spent[index], self.init[index], HELD_MAX[index]))

    def while_down(self, amounts, cycle):
        """Count the cycles with a return while link_up is low; the shim forwards none of them."""
        if any(amounts):
            self.down_returns += 1
            since = None if self.side.link_down_cycle is None else cycle - self.side.link_down_cycle
            self.down_trace.append((cycle, since, list(amounts)))


class PrefixedTlp(RawTlp):
    """A TLP led by TLP prefix DWs. Its credit class and data credits are those of the header after the prefixes."""

    def __init__(self, prefixes, header):
        super().__init__(list(prefixes) + header.dws, origin=header.origin, note=header.note)
        self.header = header

    def fc_class(self):
        return self.header.fc_class()

    def data_credits(self):
        return self.header.data_credits()


def cut_completion(raw, rcb):
    """Cut a successful completion with data at every RCB boundary, as a completer may."""
    fields = parse(raw.dws)
    if not raw.has_data or fields["status"] != CPL_SC:
        return [raw]
    lower = fields["lower_address"]
    byte_count = fields["byte_count"] or 4096
    carried = min(byte_count, 4 * raw.length - (lower & 3))
    payload = raw.payload()
    parts = []
    address = lower
    done = 0
    position = 0
    while done < carried:
        count = min(carried - done, rcb - address % rcb)
        dws = ((address & 3) + count + 3) // 4
        header = list(raw.dws[:3])
        header[0] = (header[0] & ~0x3FF) | dws
        header[1] = (header[1] & ~0xFFF) | ((byte_count - done) & 0xFFF)
        header[2] = (header[2] & ~0x7F) | (address & 0x7F)
        part = RawTlp(header + payload[position:position + dws], origin=raw.origin)
        parts.append(part)
        position += dws
        done += count
        address = (address + count) & 0x7F
    return parts
