# =============================================================================
# fwd_model.py : DANH forwarding decisions at transaction level
# =============================================================================
"""Decision, fate and counter rules of a DANH node, from the interface
specification, sections 3.2 to 3.6 and 4.8. Frames are plain dicts."""

PORT_A, PORT_B, PORT_IL, PORT_HOST = 0, 1, 2, 3
VD_NEW, VD_DUP, VD_STALE, VD_DEFER = 0, 1, 2, 3
MAC_PDELAY = 0x0180C200000E
ETYPE_PTP = 0x88F7
ETYPE_SUP = 0x88FB
HEAD_BYTES = 32

EVENTS = ("UNIQUE", "DUPLICATE", "STALE", "UNTAGGED", "OWN", "WRONG_LAN", "SUPPRESSED")


class Config:
    """Register values that steer forwarding."""

    def __init__(self, own_mac=0x02005E100001):
        self.port_enable = 0xF
        self.own_mac = own_mac
        self.host_addr = [(False, 0)] * 4
        self.pcp_map = [0x00FAC688] * 4
        self.ptp_class = 7
        self.sup_class = 7

    def copy(self):
        other = Config(self.own_mac)
        other.port_enable = self.port_enable
        other.host_addr = list(self.host_addr)
        other.pcp_map = list(self.pcp_map)
        other.ptp_class = self.ptp_class
        other.sup_class = self.sup_class
        return other

    def enabled(self, port):
        return bool((self.port_enable >> port) & 1)

    def frame_class(self, port, hdr):
        if hdr["PTP"]:
            return self.ptp_class
        if hdr["SUP"]:
            return self.sup_class
        table = self.pcp_map[port]
        if hdr["VLAN"]:
            return (table >> (3 * hdr["PCP"])) & 7
        return (table >> 24) & 7

    def to_node(self, dest):
        return dest == self.own_mac or any(valid and addr == dest for valid, addr in self.host_addr)


def multicast(mac):
    return bool((mac >> 40) & 1)


def ring_kind(hdr, length_at_header, cfg):
    """Classification of a ring frame, in the order of section 3.2."""
    if hdr["SHORT"] or (length_at_header is not None and length_at_header < HEAD_BYTES):
        return "drop"
    if hdr["PDELAY"] and not hdr["HSR"]:
        return "pdelay"
    if not hdr["HSR"]:
        return "untagged"
    if hdr["SA"] == cfg.own_mac:
        return "own"
    return "lookup"


def base_desc(port, hdr, cfg):
    return {
        "INGRESS": port,
        "CLASS": cfg.frame_class(port, hdr),
        "HSR_IN": hdr["HSR"],
        "VLAN_IN": hdr["VLAN"],
        "SEQ": hdr["SEQ"],
        "PTP": hdr["PTP"],
        "SUP": hdr["SUP"],
        "PTP_TYPE": hdr["PTP_TYPE"],
        "PTP_DOMAIN": hdr["PTP_DOMAIN"],
        "TWO_STEP": hdr["TWO_STEP"],
        "PATH": hdr["PATH"],
        "TAG_NEW": 0,
        "SEQ_NEW": 0,
        "HOLD": 0,
        "HOLD_PORT": 0,
        "HOLD_GEN": 0,
        "HOST_TAG": 0,
        "TS_REQ": 0,
        "RAW": 0,
    }


STAT_RUNT = 2


def ring_decision(port, hdr, ptp_seq, kind, verdict, cfg, ended=None, ptp_src=0):
    """Expected descriptor (without LEN) and decision-time events of a ring frame.

    verdict is (code, forward, wait_port, wait_gen) for a looked-up frame. ended
    is the end status when the frame ended before its decision, else None. Such
    a frame with a bad status has not started on any egress and is dropped, and
    a runt is counted as a runt only, not by its verdict."""
    other = PORT_B if port == PORT_A else PORT_A
    desc = base_desc(port, hdr, cfg)
    events = dict.fromkeys(EVENTS, 0)
    dest = 0
    host_copy = (hdr["PTP"] or hdr["SUP"] or kind == "pdelay") and cfg.enabled(PORT_HOST)
    if kind == "pdelay":
        dest = (1 << PORT_HOST) if host_copy else 0
    elif kind == "untagged":
        events["UNTAGGED"] = 1
    elif kind == "own":
        events["OWN"] = 1
    elif kind == "lookup" and ended:
        counted = not ended & STAT_RUNT
        code, forward = verdict[0], verdict[1]
        events["UNIQUE"] = int(counted and code == VD_NEW)
        events["DUPLICATE"] = int(counted and code == VD_DUP)
        events["STALE"] = int(counted and code == VD_STALE)
        events["SUPPRESSED"] = int(counted and not forward)
    elif kind == "lookup":
        code, forward, wait_port, wait_gen = verdict
        # a stale frame is neither delivered nor forwarded (interface 3.14)
        forward = forward and code != VD_STALE
        to_node = cfg.to_node(hdr["DA"])
        may_forward = not (to_node and not multicast(hdr["DA"])) and cfg.enabled(other)
        may_deliver = (multicast(hdr["DA"]) or to_node) and not hdr["SUP"] and cfg.enabled(PORT_IL)
        if forward and may_forward:
            dest |= 1 << other
        if code in (VD_NEW, VD_DEFER) and may_deliver:
            dest |= 1 << PORT_IL
            if code == VD_DEFER:
                desc.update(HOLD=1, HOLD_PORT=wait_port, HOLD_GEN=wait_gen)
        if host_copy:
            dest |= 1 << PORT_HOST
        events["UNIQUE"] = int(code == VD_NEW)
        events["DUPLICATE"] = int(code == VD_DUP)
        events["STALE"] = int(code == VD_STALE)
        events["SUPPRESSED"] = int(not forward)
    desc["DEST"] = dest
    desc["META"] = int(bool(dest & (1 << PORT_HOST)) or bool(hdr["PTP"]))
    desc["PTP_SEQ"] = ptp_seq if hdr["PTP"] else 0
    desc["PTP_SRC"] = ptp_src if hdr["PTP"] else 0
    return desc, events


def deferred_events(settle_ok):
    """A held copy is counted when the copy it waits for settles."""
    events = dict.fromkeys(EVENTS, 0)
    events["DUPLICATE" if settle_ok else "UNIQUE"] = 1
    return events


# -----------------------------------------------------------------------------
# Request arrival and interlink decision timing
# -----------------------------------------------------------------------------
# Cycles are those of the decision unit's own pins: hdr is the cycle of a
# header report, end that of an end report, fate the cycle of a fate pulse,
# decision that of a decision, take the cycle in which the table took the
# port's previous request. None stands for an event that has not happened.
def latest(*cycles):
    return max(c for c in cycles if c is not None)


def header_request_cycle(hdr, fate=None, decision=None):
    """HSR modes: the cycle after the header, not before the fate of the port's
    previous looked-up frame, and after the decision of its previous frame."""
    return latest(hdr + 1, fate, None if decision is None else decision + 1)


def lan_request_cycle(end, verdict=None, with_header=False):
    """DANP: the cycle after the end, and two cycles after the verdict of the port's
    previous request. A frame that ends with its header, always a runt from the MAC,
    asks a cycle later."""
    return latest(end + (2 if with_header else 1), None if verdict is None else verdict + 2)


def il_request_cycle(end, take=None):
    """Interlink: two cycles after the end, once the previous interlink request was taken."""
    return latest(end + 2, None if take is None else take + 1)


def il_decision_cycle(end, ready=None, previous=None, gap=8):
    """Latest cycle of an interlink decision. Frames leave in order, gap cycles
    apart, and a frame is decided two cycles after its end, or after the verdict
    or settlement (ready) that completes its outcome."""
    return latest(end + 2, None if ready is None else ready + 2, None if previous is None else previous + gap)


def danp_final_lookup(good, tagged, trailer_valid, length_error=False):
    """A DANP LAN frame takes a LOOKUP final at issue when it has ended good,
    within the length its HSR tag states, with a valid trailer or an HSR tag."""
    return good and not length_error and (tagged or trailer_valid)


def ring_fate(status, desc, adm_drop):
    """fate_ok: intact, and its interlink copy admitted where it had one."""
    il_copy = bool(desc["DEST"] & (1 << PORT_IL))
    return status == 0 and not (il_copy and (adm_drop >> PORT_IL) & 1)


def il_decision(hdr, ptp_seq, status, length, cfg, ptp_src=0):
    desc = base_desc(PORT_IL, hdr, cfg)
    good = status == 0 and not hdr["SHORT"]
    dest = 0
    if good:
        dest = ((1 << PORT_A) if cfg.enabled(PORT_A) else 0) | ((1 << PORT_B) if cfg.enabled(PORT_B) else 0)
    desc.update(DEST=dest, TAG_NEW=1, SEQ_NEW=1, SEQ=0, PATH=0, META=int(bool(hdr["PTP"])), LEN=length)
    desc["PTP_SEQ"] = ptp_seq if hdr["PTP"] else 0
    desc["PTP_SRC"] = ptp_src if hdr["PTP"] else 0
    if not hdr["PTP"]:
        desc.update(PTP_TYPE=0, PTP_DOMAIN=0, TWO_STEP=0)
    return desc


def host_decision(side, status, length, cfg):
    redundant = side["redundant"]
    dest = 0
    if status == 0:
        if redundant:
            dest = sum(1 << p for p in (PORT_A, PORT_B) if cfg.enabled(p))
        else:
            dest = sum(1 << p for p in (PORT_A, PORT_B, PORT_IL) if (side["mask"] >> p) & 1 and cfg.enabled(p))
    desc = dict.fromkeys(
        ["HSR_IN", "VLAN_IN", "SEQ", "PTP", "SUP", "META", "HOLD", "HOLD_PORT", "HOLD_GEN", "PTP_TYPE", "PTP_DOMAIN", "TWO_STEP", "PTP_SEQ", "PATH"],
        0,
    )
    desc.update(
        INGRESS=PORT_HOST,
        CLASS=side["class"],
        DEST=dest,
        TAG_NEW=int(redundant),
        SEQ_NEW=int(redundant),
        RAW=int(not redundant),
        HOST_TAG=side["tag"],
        TS_REQ=side["ts_request"],
        LEN=length,
    )
    return desc


# -----------------------------------------------------------------------------
# Operating modes
# -----------------------------------------------------------------------------
# These rules take plain values so that a harness with several node models
# (a RedBox pair, a QuadBox pair) can apply them to each node alike.
MODE_DANH = 0
MODE_DANP = 1
MODE_REDBOX_SAN = 2
MODE_REDBOX_PRP = 3
MODE_QUADBOX = 4
MODE_NAMES = ("DANH", "DANP", "HSR-SAN RedBox", "HSR-PRP RedBox", "QuadBox")
HSR_MODES = (MODE_DANH, MODE_REDBOX_SAN, MODE_REDBOX_PRP, MODE_QUADBOX)
REDBOX_MODES = (MODE_REDBOX_SAN, MODE_REDBOX_PRP, MODE_QUADBOX)

LAN_A = 0xA
LAN_B = 0xB
CTRL_ENABLES = 0xF


def lan_of_port(port):
    return LAN_A if port == PORT_A else LAN_B


def ctrl_write_accepted(old, new):
    """Whether a CTRL write is taken (interface 3.12): same mode, or every enable clear before it."""
    old_mode = (old >> 4) & 7
    new_mode = (new >> 4) & 7
    if new_mode >= len(MODE_NAMES):
        return False
    return new_mode == old_mode or not old & CTRL_ENABLES


def ring_delivery(mode, is_multicast, to_node, netid_match=False):
    """Where a new ring frame is delivered: 'interlink', 'host' or None (HSR modes)."""
    if mode == MODE_DANH:
        return "interlink" if is_multicast or to_node else None
    if is_multicast:
        return None if netid_match else "interlink"
    if to_node:
        return "host"
    return None if netid_match else "interlink"


def ring_forwarded(is_multicast, to_node, verdict_forward, stale, other_enabled):
    """Ring-to-ring forwarding in every HSR mode: a stale frame never goes on."""
    if stale or not other_enabled:
        return False
    if to_node and not is_multicast:
        return False
    return verdict_forward


def lan_delivery(is_multicast, to_node):
    """DANP: a LAN frame goes up when it is a multicast or addressed to the node."""
    return is_multicast or to_node


def interlink_rule(mode, tagged, trailer_valid, is_ptp=False):
    """What the block does with a good interlink frame.

    'hsr'      HSR tag inserted with the node's number, both ring ports, MARK
    'prp'      trailer appended with the node's number and each LAN's identifier, MARK
    'plain'    both LANs unchanged, no number (PTP in DANP)
    'trailer'  interlink LOOKUP by the trailer, then a tag with the trailer's number
    'tagged'   interlink LOOKUP by the HSR tag, then sent unchanged
    'untagged' dropped and counted (QuadBox)
    """
    if mode == MODE_DANP:
        return "plain" if is_ptp else "prp"
    if mode == MODE_REDBOX_PRP and trailer_valid:
        return "trailer"
    if mode == MODE_QUADBOX:
        return "tagged" if tagged else "untagged"
    return "hsr"


def host_redundant_rule(mode, is_ptp=False):
    """Redundant host sends and supervision frames: the DANH path in HSR modes, DANP in DANP."""
    if mode == MODE_DANP:
        return "plain" if is_ptp else "prp"
    return "hsr"


def interlink_verdict(entry_state):
    """Interlink LOOKUP outcome (interface 3.14) from the entry state of its source and number.

    entry_state is 'absent', 'ahead', 'restart', 'window_clear', 'window_failed', 'window_seen',
    'pending' or 'stale'. Returns (action, counter) with action 'send', 'drop' or 'hold'."""
    if entry_state in ("absent", "ahead", "restart", "window_clear", "window_failed"):
        return "send", "UNIQUE"
    if entry_state == "window_seen":
        return "drop", "DUPLICATE"
    if entry_state == "pending":
        return "hold", None
    return "drop", "STALE"


def prp_path_field(netid, lan_b):
    """Path field of a tag that an HSR-PRP RedBox puts on a trailer frame: {NetId, LanId}."""
    return ((netid & 7) << 1) | (1 if lan_b else 0)


def netid_of_path(path):
    return (path >> 1) & 7
