# =============================================================================
# axis_model.py : model of the AXI4-Stream ingress and egress rules
# =============================================================================
"""Frame-level model of the stream ports, from the interface specification,
sections 2.3 and 2.4, and the internal stream status codes.

The ingress model takes the beats that the block accepts, in order, and
returns the frames it passes on with their status, together with the counter
events. The egress model gives the sideband of a frame sent to the host.
"""

# -----------------------------------------------------------------------------
# Status bits of the internal stream
# -----------------------------------------------------------------------------
STAT_FCS = 1 << 0
STAT_RUNT = 1 << 1
STAT_OVERSIZE = 1 << 2
STAT_XGMII = 1 << 3
STAT_TRUNC = 1 << 4

MIN_BYTES = 14
FCS_BYTES = 4

TUSER_SOF = 1 << 0
TUSER_BAD = 1 << 1

KIND_OTHER = 0
KIND_PTP = 1
KIND_PDELAY = 2
KIND_SUP = 3


class Beat:
    """One accepted ingress beat."""

    def __init__(self, data, last, user):
        self.data = bytes(data)
        self.last = last
        self.user = user

    @property
    def sof(self):
        return bool(self.user & TUSER_SOF)

    @property
    def bad(self):
        return bool(self.user & TUSER_BAD)


class IngressFrame:
    def __init__(self, data, status, side):
        self.data = bytes(data)
        self.status = status
        self.side = side

    def __repr__(self):
        return "IngressFrame(len=%d, status=%#x, side=%#x)" % (len(self.data), self.status, self.side)


class IngressModel:
    """Ingress rules of s_il and s_host.

    Beats before the first start-of-frame bit are discarded. A start inside an
    open frame ends that frame as cut (XGMII error and truncated), counted as a
    bad preamble. The bad-frame bit on the last beat is an XGMII error, counted
    as an FCS error. A frame longer than MAX_LEN - 4 bytes ends at the beat
    that passes that length, with the oversize status, and the rest of it is
    discarded up to tlast. A frame shorter than 14 bytes is a runt. One reason
    is counted for each bad frame, in the order bad bit, oversize, runt.
    """

    def __init__(self, max_len):
        self.limit = max(max_len - FCS_BYTES, 0)
        self.frames = []
        self.counts = {"rx": 0, "fcs_error": 0, "runt": 0, "oversize": 0, "bad_preamble": 0}
        self._open = None
        self._side = 0
        self._discard = False

    def _end(self, status):
        self.frames.append(IngressFrame(self._open, status, self._side))
        self.counts["rx"] += 1
        if status & STAT_TRUNC:
            self.counts["bad_preamble"] += 1
        elif status & STAT_XGMII:
            self.counts["fcs_error"] += 1
        elif status & STAT_OVERSIZE:
            self.counts["oversize"] += 1
        elif status & STAT_RUNT:
            self.counts["runt"] += 1
        self._open = None

    def beat(self, beat):
        if beat.sof:
            if self._open is not None:
                self._end(STAT_XGMII | STAT_TRUNC)
            self._discard = False
            self._open = bytearray()
            self._side = beat.user
        elif self._open is None:
            if self._discard and beat.last:
                self._discard = False
            return
        self._open += beat.data
        too_long = len(self._open) > self.limit
        if beat.last:
            if beat.bad:
                self._end(STAT_XGMII)
            elif too_long:
                self._end(STAT_OVERSIZE)
            elif len(self._open) < MIN_BYTES:
                self._end(STAT_RUNT)
            else:
                self._end(0)
        elif too_long:
            self._end(STAT_OVERSIZE)
            self._discard = True

    def reset(self):
        self._open = None
        self._discard = False


def host_kind(ingress, hsr_in, ptp, sup, ptp_type=2):
    """Frame kind on m_host_tuser (interface specification, sections 2.4, 3.2
    and 3.12). An untagged ring frame is a peer-delay frame unless it is a PTP
    frame other than a peer-delay message or a supervision frame, which DANP
    LANs carry untagged."""
    own_kind = (ptp and ptp_type not in (0x2, 0x3, 0xA)) or sup
    if ingress in (0, 1) and not hsr_in and not own_kind:
        return KIND_PDELAY
    if ptp:
        return KIND_PTP
    if sup:
        return KIND_SUP
    return KIND_OTHER
