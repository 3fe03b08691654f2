# Forwarded read tracker model

from . import tlp as T
from .readmodel import byte_range, failure_cycles, sub_requests, pieces

EVT_CPL_UNEXP = 11
EVT_RX_POISONED = 14
EVT_ECC_COR = 8
EVT_ECC_UNCOR = 9
EVT_CPL_TIMEOUT = 12
MAX_BYTE_COUNT = 4096
CYCLES_PER_US = 400
# The specification allows 2 us between the timeout and the answer.
TIMEOUT_SLACK_CYCLES = 2 * CYCLES_PER_US
# A completion that enters this close to its read's timeout may still reach the tracker after the sweep.
MEET_MARGIN_CYCLES = 64


class SubRequest:
    """One sub-request of a forwarded read, from prediction to the end of its tag."""

    def __init__(self, read, number, spec, header):
        self.read = read
        self.number = number
        self.spec = spec
        self.dws = header
        self.addr = spec.addr
        self.state = "queued"
        self.optional = False
        self.tag = None
        self.departed = None
        self.next_byte = spec.first_byte
        self.lacking = spec.byte_count
        self.completer = None
        self.data = {}
        self.poison = []
        self.fail_status = None
        self.fence = []
        self.quarantined = False
        self.emitted = []
        self.contested = None
        self.plain_fence = []

    @property
    def hdr_dw(self):
        return 4 if self.dws[0] >> 29 & 1 else 3

    @property
    def end_byte(self):
        return self.spec.first_byte + self.spec.byte_count

    def __repr__(self):
        return "sub-request %d of %r at %#x (%s, tag %s)" % (self.number, self.read.raw, self.addr, self.state,
                                                             self.tag)


class ForwardedRead:
    def __init__(self, index, raw, fields, cycle, address):
        self.index = index
        self.raw = raw
        self.fields = fields
        self.cycle = cycle
        self.address = address
        self.first_byte, self.byte_count = byte_range(address, fields["length"], fields["first_be"],
                                                      fields["last_be"])
        self.subs = []
        self.pieces = []
        self.head = 0
        self.finished = False
        self.aborted = False
        self.timed_out = False
        # Set where an injected buffer error may poison the pieces
        self.may_fail = False


class ReadTracker:
    """Predicts sub-requests, tracker decisions and completion pieces of forwarded reads."""

    def __init__(self, model):
        self.model = model
        self.env = model.env
        self.open_reads = []
        # Departed sub-requests by egress side and tag
        self.by_tag = [{}, {}]
        self.recent = []
        self.last_sweep = 0

    @property
    def board(self):
        return self.env.scoreboard

    def busy(self):
        """Reads still open and tags that still wait for completions."""
        if self.env.cycle - self.last_sweep >= 64:
            self.last_sweep = self.env.cycle
            self.expire()
        waiting = sum(1 for tags in self.by_tag for sub in tags.values() if sub.state in ("pending", "orphan"))
        return len(self.open_reads) + waiting

    # Timeouts
    def timeout_cycles(self):
        return self.model.cpl_timeout * CYCLES_PER_US

    def expire(self):
        """Time out every read and orphan whose answer window has closed."""
        now = self.env.cycle
        for read in list(self.open_reads):
            if now > read.cycle + self.timeout_cycles() + TIMEOUT_SLACK_CYCLES:
                self.time_out(read)
        for index in range(2):
            for sub in list(self.by_tag[index].values()):
                if sub.state == "orphan" and now > sub.read.cycle + self.timeout_cycles() + TIMEOUT_SLACK_CYCLES:
                    sub.state = "quarantined"
                    self.env.cover["orphan quarantined"] += 1

    def may_time_out(self, read):
        return self.env.cycle >= read.cycle + self.timeout_cycles()

    def time_out(self, read, upto=None):
        """Fail the unresolved sub-requests of a read by timeout; sent ones are quarantined.

        The sweep fails each tag on its own visit, so the tags of one read fail up to 256 cycles apart, and in
        all-ones mode the read goes on after a failed sub-request. upto is then the first byte of the answer
        that shows the failure, and only the sub-requests that start at or before it fail now. The others
        wait for their own answer or for the end of the window.
        """
        if read.finished:
            return

        # Accept the contested completions that reached the tracker before any tag of the read could fail.
        # A complete sub-request behind the failed one is then freed by the abort without quarantine, as the
        # rule on aborted reads in Completion tracking requires.
        for sub in read.subs[read.head:]:
            if sub.contested is not None and self.won_before_timeout(sub):
                self.win_meeting(sub)
        if read.finished:
            return
        if not read.timed_out:
            read.timed_out = True
            self.env.log.info("read %r timed out (arrived in cycle %d)", read.raw, read.cycle)
            self.env.cover["read timed out"] += 1
            self.env.fcov.timed_out()
            # Counted where the sub-request's completion would have entered
            self.model.event(1 - read.index, EVT_CPL_TIMEOUT)
        all_ones = self.model.cpl_mode >> read.index & 1
        if not all_ones and upto is not None:
            for sub in read.subs[read.head:]:
                if sub.contested is not None and sub.spec.first_byte > upto:
                    self.open_meeting(sub)
        for sub in read.subs[read.head:]:
            if all_ones and upto is not None and sub.spec.first_byte > upto:
                break
            if sub.contested is not None:
                self.lose_meeting(sub)
            if sub.state == "queued":
                sub.optional = True
                sub.state = "failed"
            elif sub.state in ("pending", "orphan"):
                sub.state = "failed"
                sub.quarantined = True
            else:
                continue
            sub.fail_status = T.CPL_CA
            sub.data = {}
            sub.poison = []
        queue = self.board.local[read.index]
        before = len(queue)
        self.advance(read)
        if len(queue) > before:
            queue[before].deadline = read.cycle + self.timeout_cycles() + TIMEOUT_SLACK_CYCLES

    def earliest_expiry(self, read):
        """First cycle in which a completion entering may find a tag of the read already failed by its stamp."""
        timeout = lowest_setting(self.model.timeout_history, read.cycle)
        return read.cycle + failure_cycles(timeout)[0] - MEET_MARGIN_CYCLES

    def won_before_timeout(self, sub):
        """Whether a contested completion entered before the earliest cycle at which its read can fail."""
        return sub.contested_cycle < self.earliest_expiry(sub.read)

    def read_for(self, index, fields):
        """The open read of side index with this requester ID and tag."""
        for read in self.open_reads:
            if read.index == index and read.fields["rid"] == fields["rid"] and read.fields["tag"] == fields["tag"]:
                return read
        return None

    def unpredicted(self, index, raw):
        """A completion toward side index that nothing predicted: accept it if it is a timeout answer."""
        read = self.read_for(index, T.parse(raw.dws))
        if read is None:
            return False
        contested = [sub for sub in read.subs[read.head:] if sub.contested is not None]
        if contested and not self.looks_failed(raw, contested[0]):
            # The completions that met the timeout won: apply them in arrival order
            for sub in contested:
                self.win_meeting(sub)
            return True
        if not self.may_time_out(read):
            return False
        remaining = T.parse(raw.dws)["byte_count"] or MAX_BYTE_COUNT
        self.time_out(read, upto=read.first_byte + read.byte_count - remaining)
        return True

    def looks_failed(self, raw, sub):
        """Whether the answer shows the failure rather than the data of a contested completion."""
        fields = T.parse(raw.dws)
        if fields["status"] != T.CPL_SC:
            return True
        data = raw.payload()
        stored = sub.contested[0].payload()
        return bool(data) and all(value == 0xFFFFFFFF for value in data) and \
            not all(value == 0xFFFFFFFF for value in stored)

    def win_meeting(self, sub):
        raw, fields, index = sub.contested
        sub.contested = None
        self.env.cover["completion met the timeout and won"] += 1
        self.env.log.info("completion %r won against the timeout of its read", raw)
        self.accept(index, raw, fields, sub, fence=sub.contested_fence)

    def lose_meeting(self, sub):
        raw, fields, index = sub.contested
        sub.contested = None
        self.env.cover["completion met the timeout and lost"] += 1
        self.env.log.info("completion %r lost against the timeout of its read", raw)
        self.model.event(index, EVT_CPL_UNEXP, raw.dws[:raw.hdr_dw])

    def open_meeting(self, sub):
        """A contested completion behind the sub-request that an abort names, which the answer does not decide.

        Its tag is freed at once if the completion was taken first, or met an orphan after the abort. It is
        quarantined, and the completion is unexpected, only if its own sweep visit came first.
        """
        raw, fields, index = sub.contested
        sub.contested = None
        self.env.cover["completion met the timeout behind the abort"] += 1
        self.env.log.info("completion %r met the timeout behind the sub-request that the abort names, "
                          "so its tag may be free and it may be unexpected", raw)
        self.release(index, sub)
        sub.state = "freed"
        sub.data = {}
        self.model.possible_event(index, EVT_CPL_UNEXP, raw.dws[:raw.hdr_dw], since=sub.contested_cycle)

    # Completion buffer errors
    def buffer_error(self, index, address, length, uncorrectable=True):
        """A buffer line holding [address, address + length) of a read of direction 1 - index has an ECC error.

        index is the side where the completions entered, where the error is counted.
        """
        self.model.event(index, EVT_ECC_UNCOR if uncorrectable else EVT_ECC_COR)
        if not uncorrectable:
            return
        for read in self.open_reads + self.recent:
            if read.index != 1 - index:
                continue
            for sub in read.subs:
                if sub.spec.first_byte < address + length and address < sub.end_byte:
                    sub.poison.append((address, address + length))
                    for cpl in sub.emitted:
                        if cpl.low < address + length and address < cpl.high and cpl in self.board.local[read.index]:
                            cpl.dws[0] |= 1 << 14
                            cpl.data_mask = [0] * len(cpl.data_mask)

    # Requests
    def forward(self, index, raw, fields, egress_address):
        """A read that hit an allowed window; its sub-requests leave on the other side."""
        model = self.model
        ingress = model.function[index]
        egress = model.function[1 - index]
        if not model.usable(1 - index):
            self.env.cover["read answered without tags"] += 1
            read = ForwardedRead(index, raw, fields, self.env.cycle, fields["address"])
            self.answer_without_tags(read)
            return ("read_no_tags", read)
        read = ForwardedRead(index, raw, fields, self.env.cycle, egress_address)
        self.env.cover["read of %s bytes" % size_class(read.byte_count)] += 1

        # Cut at the egress MRRS
        specs = sub_requests(egress_address, fields["length"], fields["first_be"], fields["last_be"],
                             egress.mrrs_bytes())
        attr = egress_attr(egress, fields["attr"])
        for number, spec in enumerate(specs):
            four_dw = spec.addr >= 1 << 32
            header = [T.dw0(T.FMT_4DW if four_dw else T.FMT_3DW, T.TYPE_MEM, spec.length_dw, fields["tc"], attr),
                      (egress.rid() << 16) | (spec.last_be << 4) | spec.first_be]
            header += [spec.addr >> 32, spec.addr & 0xFFFFFFFF] if four_dw else [spec.addr]
            read.subs.append(SubRequest(read, number, spec, header))
        self.env.cover["read in %d sub-requests" % len(specs)] += 1
        read.pieces = pieces(read.first_byte, read.byte_count, [sub.spec for sub in read.subs],
                             ingress.mps_bytes())

        # Stamp the fence: every earlier posted write of this side leaves first
        plain = [piece.source for piece in self.board.posted[1 - index] if not getattr(piece, "optional", False)]
        fence = plain
        if fields["attr"] & T.ATTR_IDO:
            fence = [source for source in fence if T.parse(source.dws)["rid"] == fields["rid"]]
        for sub in read.subs:
            sub.fence = fence
            sub.plain_fence = plain
        self.open_reads.append(read)
        return ("read", read)

    def tag_free_at(self, sub):
        """First cycle at which the bridge may give the tag of an unanswered sub-request to another."""
        timeout = lowest_setting(self.model.timeout_history, sub.read.cycle)
        quarantine = lowest_setting(self.model.quarantine_history, sub.read.cycle) or 1
        return sub.read.cycle + (timeout + quarantine) * CYCLES_PER_US

    def departed(self, sub, tag, raw):
        """The scoreboard matched a sub-request on the egress side."""
        sub.tag = tag
        sub.departed = self.env.cycle
        # A tag cancelled while its sub-request is leaving counts as sent.
        if sub.state == "cancelled":
            sub.state = "orphan"
        elif sub.state == "failed":
            sub.quarantined = True
        else:
            sub.state = "pending"
        self.by_tag[1 - sub.read.index][tag] = sub

    # Completions from the peer
    def completion(self, index, raw, fields):
        """A completion that entered on side index; return the model outcome."""
        sub = self.by_tag[index].get(fields["tag"])
        header = raw.dws[:raw.hdr_dw]
        if sub is not None and sub.state in ("pending", "orphan"):
            late = self.env.cycle - (sub.read.cycle + self.timeout_cycles())
            if late > TIMEOUT_SLACK_CYCLES:
                self.time_out(sub.read)
                if sub.state == "orphan":
                    sub.state = "quarantined"
            elif late >= -MEET_MARGIN_CYCLES and sub.contested is None and sub.state == "pending" and \
                    not self.reject_reason(index, raw, fields, sub) and self.finishes(raw, fields, sub):
                # Either outcome is allowed, so the answer on the requester's side decides.
                self.env.log.info("completion %r meets the timeout of its read (%d cycles after it)", raw, late)
                sub.contested = (raw, fields, index)
                sub.contested_cycle = self.env.cycle
                # Keep the fence the completion got as it arrived, for when it turns out to have won
                sub.contested_fence = self.posted_fence(index)
                self.env.cover["completion meets the timeout"] += 1
                self.env.fcov.contested()
                return ("cpl_contested",)
            elif sub.state == "orphan" and self.env.cycle >= self.earliest_expiry(sub.read) and \
                    not self.reject_reason(index, raw, fields, sub):
                # The sweep quarantines an orphan once its stamp runs out, and no answer shows which came
                # first, so take the completion and leave its Unexpected Completion open.
                self.env.log.info("completion %r for an orphan meets the timeout of its read (%d cycles after it), "
                                  "so it may be unexpected", raw, late)
                self.model.possible_event(index, EVT_CPL_UNEXP, header, since=self.env.cycle)
                self.env.cover["completion for an orphan meets the timeout"] += 1
                return self.accept(index, raw, fields, sub)
        reason = self.reject_reason(index, raw, fields, sub)
        if reason:
            self.env.log.info("side %s: unexpected completion %r (%s)", "ab"[index], raw, reason)
            self.model.event(index, EVT_CPL_UNEXP, header)
            self.env.cover["unexpected completion, %s" % reason] += 1
            return ("unexpected_cpl", reason)
        return self.accept(index, raw, fields, sub)

    @staticmethod
    def finishes(raw, fields, sub):
        """Whether a completion that passed the checks ends its sub-request."""
        if fields["status"] != T.CPL_SC:
            return True
        return 4 * raw.length - (fields["lower_address"] & 3) >= sub.lacking

    def posted_fence(self, index):
        """Posted writes that entered on side index and have not left yet."""
        return [piece.source for piece in self.board.posted[1 - index] if not getattr(piece, "optional", False)]

    def accept(self, index, raw, fields, sub, fence=None):
        sub.completer = fields["cid"]
        status = fields["status"]
        if status != T.CPL_SC:
            self.env.cover["completion status %d from the peer" % status] += 1
            self.release(index, sub)
            if sub.state == "orphan":
                sub.state = "freed"
                return ("cpl_orphan",)
            sub.state = "failed"
            sub.fail_status = T.CPL_UR if status == T.CPL_UR else T.CPL_CA
            sub.data = {}
            sub.poison = []
            self.advance(sub.read)
            return ("cpl_failed",)

        # Take the data of a successful completion
        carried = min(fields["byte_count"] or MAX_BYTE_COUNT, 4 * raw.length - (fields["lower_address"] & 3))
        start = sub.next_byte
        first_dw = start & ~3
        for k, value in enumerate(raw.payload()):
            sub.data[first_dw + 4 * k] = value
        if fields["ep"]:
            self.model.event(index, EVT_RX_POISONED)
            sub.poison.append((start, start + carried))
            self.env.cover["poisoned completion"] += 1
        sub.next_byte += carried
        sub.lacking -= carried
        if sub.lacking:
            return ("cpl_partial",)
        self.release(index, sub)
        if sub.state == "orphan":
            sub.state = "freed"
            return ("cpl_orphan",)
        sub.state = "complete"
        sub.fence_completion = self.posted_fence(index) if fence is None else fence
        self.advance(sub.read)
        return ("cpl_done",)

    def reject_reason(self, index, raw, fields, sub):
        if sub is None:
            return "no tag"
        if sub.state not in ("pending", "orphan"):
            return "tag %s" % sub.state
        if fields["rid"] != self.model.function[index].rid():
            return "requester ID"
        if sub.completer is not None and fields["cid"] != sub.completer:
            return "completer ID"
        if fields["status"] != T.CPL_SC:
            return None
        if not raw.has_data:
            return "no data"
        lower = fields["lower_address"]
        if (fields["byte_count"] or MAX_BYTE_COUNT) != sub.lacking:
            return "byte count"
        if lower != sub.next_byte & 0x7F:
            return "lower address"
        if raw.length > ((lower & 3) + sub.lacking + 3) // 4:
            return "length"
        carried = min(sub.lacking, 4 * raw.length - (lower & 3))
        if carried < sub.lacking and (sub.next_byte + carried) % 64:
            return "end not on 64 bytes"
        return None

    def release(self, index, sub):
        if self.by_tag[index].get(sub.tag) is sub:
            del self.by_tag[index][sub.tag]
        self.board.release_tag(index, sub.tag)

    def reuse(self, index, tag):
        """A departing sub-request takes a tag whose old sub-request never finished."""
        old = self.by_tag[index].pop(tag, None)
        if old is not None:
            self.env.log.info("tag %d on side %s reused after %r", tag, "ab"[index], old)

    # Emission toward the requester
    def advance(self, read):
        """Emit every resolved sub-request at the head of the chain, in address order."""
        while read.head < len(read.subs) and not read.finished:
            sub = read.subs[read.head]
            if sub.state == "complete":
                self.emit(read, sub, all_ones=False)
            elif sub.state == "failed":
                if self.model.cpl_mode >> read.index & 1:
                    self.emit(read, sub, all_ones=True)
                else:
                    self.abort(read, sub)
                    return
            else:
                return
            sub.state = "freed"
            read.head += 1
        if read.head == len(read.subs):
            self.finish(read)

    def finish(self, read):
        read.finished = True
        if read in self.open_reads:
            self.open_reads.remove(read)
            self.recent = (self.recent + [read])[-64:]

    def emit(self, read, sub, all_ones):
        ingress = self.model.function[read.index]
        fence = [] if read.fields["attr"] & (T.ATTR_RO | T.ATTR_IDO) else getattr(sub, "fence_completion", [])
        read_end = read.first_byte + read.byte_count
        for number, piece in enumerate(read.pieces):
            if not sub.spec.first_byte <= piece.first_byte < sub.end_byte:
                continue
            end = read.pieces[number + 1].first_byte if number + 1 < len(read.pieces) else read_end
            first_dw = piece.first_byte & ~3
            data, mask = [], []
            for k in range(piece.length_dw):
                address = first_dw + 4 * k
                data.append(0xFFFFFFFF if all_ones else sub.data.get(address, 0))
                mask.append(self.byte_mask(read, address, piece.first_byte, end))
            poisoned = not all_ones and any(low < end and piece.first_byte < high for low, high in sub.poison)
            cpl = T.completion(ingress.rid(), T.CPL_SC, read.fields["rid"], read.fields["tag"],
                               piece.byte_count_field, piece.lower_address, data=data, tc=read.fields["tc"],
                               attr=completion_attr(ingress, read.fields["attr"]))
            if poisoned:
                cpl.dws[0] |= 1 << 14
                mask = [0] * len(mask)
                self.env.cover["poisoned piece"] += 1
            cpl.data_mask = mask
            cpl.may_fail = read.may_fail
            cpl.mergeable = all_ones and all(later.departed is None for later in read.subs)
            cpl.fence = fence
            cpl.plain_fence = getattr(sub, "fence_completion", [])
            cpl.source = read.raw
            cpl.low, cpl.high = piece.first_byte, end
            sub.emitted.append(cpl)
            self.board.local[read.index].append(cpl)
            self.env.cover["piece of %d DW" % piece.length_dw if piece.length_dw < 4 else "piece of 4 DW or more"] += 1

    def byte_mask(self, read, address, low, high):
        """Bits of the DW at address that carry enabled bytes of the read within [low, high)."""
        fields = read.fields
        length = fields["length"]
        first_dw = read.address & ~3
        if length == 1 and fields["first_be"] == 0:
            return 0
        position = (address - first_dw) // 4
        be = fields["first_be"] if position == 0 else (fields["last_be"] if position == length - 1 else 0xF)
        mask = 0
        for byte in range(4):
            if be >> byte & 1 and low <= address + byte < high:
                mask |= 0xFF << (24 - 8 * byte)
        return mask

    def abort(self, read, sub):
        """Completer-abort mode: one completion with the failure ends the read."""
        ingress = self.model.function[read.index]
        remaining = read.first_byte + read.byte_count - sub.spec.first_byte
        cpl = T.completion(ingress.rid(), sub.fail_status, read.fields["rid"], read.fields["tag"],
                           remaining % MAX_BYTE_COUNT, sub.spec.first_byte & 0x7F, tc=read.fields["tc"],
                           attr=completion_attr(ingress, read.fields["attr"]))
        cpl.data_mask = []
        cpl.fence = []
        cpl.source = read.raw
        self.board.local[read.index].append(cpl)
        sub.state = "freed"
        read.aborted = True
        self.env.cover["read aborted in completer-abort mode"] += 1

        # Cancel, orphan or free the rest of the chain
        for later in read.subs[sub.number + 1:]:
            if later.state == "queued":
                later.state = "cancelled"
                later.optional = True
            elif later.state == "pending":
                later.state = "orphan"
            elif later.state == "complete":
                later.state = "freed"
        self.finish(read)

    def answer_without_tags(self, read):
        """A read toward an unusable peer is answered on its own side in the direction's mode."""
        ingress = self.model.function[read.index]
        fields = read.fields
        attr = completion_attr(ingress, fields["attr"])
        if not self.model.cpl_mode >> read.index & 1:
            cpl = T.completion(ingress.rid(), T.CPL_CA, fields["rid"], fields["tag"],
                               read.byte_count % MAX_BYTE_COUNT, read.first_byte & 0x7F, tc=fields["tc"], attr=attr)
            cpl.data_mask = []
            cpl.fence = []
            cpl.source = read.raw
            self.board.local[read.index].append(cpl)
            return
        # A read without tags has no sub-request boundaries, so only the requester's MPS cuts it
        cuts = pieces(read.first_byte, read.byte_count, [], ingress.mps_bytes())
        for number, piece in enumerate(cuts):
            end = cuts[number + 1].first_byte if number + 1 < len(cuts) else read.first_byte + read.byte_count
            first_dw = piece.first_byte & ~3
            data = [0xFFFFFFFF] * piece.length_dw
            cpl = T.completion(ingress.rid(), T.CPL_SC, fields["rid"], fields["tag"], piece.byte_count_field,
                               piece.lower_address, data=data, tc=fields["tc"], attr=attr)
            cpl.data_mask = [self.byte_mask(read, first_dw + 4 * k, piece.first_byte, end)
                             for k in range(piece.length_dw)]
            cpl.fence = []
            cpl.source = read.raw
            self.board.local[read.index].append(cpl)

    # Link events
    def side_down(self, index):
        """Side index went down: its reads are dropped and reads toward it are flushed."""
        for read in list(self.open_reads):
            if read.index == index:
                # Reads from the down side: their pending tags become orphans, queued output is discarded.
                for sub in read.subs:
                    if sub.state == "queued":
                        sub.state = "cancelled"
                        sub.optional = True
                    elif sub.state == "pending":
                        sub.state = "orphan"
                self.finish(read)
        for read in list(self.open_reads):
            if read.index != 1 - index:
                continue
            # Reads toward the down side: every pending tag fails and is freed at once.
            for sub in read.subs:
                if sub.state in ("queued", "pending"):
                    if sub.state == "queued":
                        sub.optional = True
                    if sub.tag is not None:
                        self.release(index, sub)
                    sub.state = "failed"
                    sub.fail_status = T.CPL_CA
            self.advance(read)
        for tag, sub in list(self.by_tag[index].items()):
            self.release(index, sub)


def lowest_setting(history, since):
    """Lowest value of an APB setting in force at cycle since or written after it.

    A read keeps the setting of its stamp or follows a later write, and a tag may therefore be freed by the
    lower of the two, so the bound on tag reuse takes the minimum.
    """
    in_force = [value for cycle, value in history if cycle <= since][-1:]
    later = [value for cycle, value in history if cycle > since]
    return min(in_force + later)


def egress_attr(egress, attr):
    if not egress.devctl & (1 << 4):
        attr &= ~T.ATTR_RO
    if not egress.devctl & (1 << 11):
        attr &= ~T.ATTR_NS
    if not egress.devctl2 & (1 << 8):
        attr &= ~T.ATTR_IDO
    return attr


def completion_attr(ingress, attr):
    keep = T.ATTR_RO | T.ATTR_NS
    if ingress.devctl2 & (1 << 9):
        keep |= T.ATTR_IDO
    return attr & keep


def size_class(count):
    for limit in (4, 64, 256, 512, 1024, 4096):
        if count <= limit:
            return "up to %d" % limit
    return "more"
