# =============================================================================
# mode_rules.py : decisions of the five operating modes, transaction level
# =============================================================================
"""Ring, LAN, interlink and host decisions of every mode, from the interface
specification, sections 3.12 to 3.14. DANH decisions come from fwd_model;
the rules here add what the other modes change."""

import fwd_model as fm

DANH, DANP, REDBOX_SAN, REDBOX_PRP, QUADBOX = range(5)
HSR_MODES = (DANH, REDBOX_SAN, REDBOX_PRP, QUADBOX)
LAN_ID = (0xA, 0xB)

EVENTS = fm.EVENTS + ("NO_TRAILER",)


class Mode:
    """Mode register and PRP_CFG fields."""

    def __init__(self, mode=DANH, netid=0, redbox_lan=0):
        self.mode = mode
        self.netid = netid
        self.redbox_lan = redbox_lan

    @property
    def box_lan(self):
        return LAN_ID[self.redbox_lan]


def ring_kind(mode, hdr, length_at_header, cfg):
    """Classification at the header. 'prp' frames of DANP are decided at their end."""
    if hdr["SHORT"] or (length_at_header is not None and length_at_header < fm.HEAD_BYTES):
        return "drop"
    if hdr["PDELAY"] and not hdr["HSR"]:
        return "pdelay"
    if mode.mode == DANP and hdr["PTP"]:
        return "pdelay"
    if not hdr["HSR"]:
        return "prp" if mode.mode == DANP else "untagged"
    if hdr["SA"] == cfg.own_mac:
        return "own"
    return "lookup"


def stated_length(hdr, max_len):
    """Length an HSR tag states: LSDU size plus the header before the tag's path field."""
    if not hdr["HSR"] or hdr["SIZE"] < 6:
        return 0
    length = max(60, hdr["SIZE"] + (18 if hdr["VLAN"] else 14))
    return length if length <= max_len - 4 else 0


def length_error(frame):
    """A ring frame that ends longer than its stated length, whenever it is decided."""
    stated = stated_length(frame.hdr, frame.max_len)
    return bool(stated) and frame.length > stated


def final_at_end(mode, frame):
    """DANP frames that may take a LOOKUP do so at their end, final at issue."""
    return mode is not None and mode.mode == DANP and frame.kind in ("prp", "lookup")


def looked_up(frame):
    """A ring frame takes a LOOKUP: an HSR frame at its header, or in DANP a
    frame that ends good with a trailer or an HSR tag."""
    if final_at_end(frame.mode, frame):
        return fm.danp_final_lookup(frame.status == 0, frame.kind == "lookup", frame.rct is not None,
                                    length_error(frame))
    return frame.kind == "lookup"


def ring_decision(mode, port, frame, verdict, cfg, ended):
    """Expected descriptor (without LEN) and decision-time events of a ring or LAN frame."""
    hdr = frame.hdr
    kind = frame.kind
    m = mode.mode
    if m == DANH and kind != "prp":
        desc, events = fm.ring_decision(port, hdr, frame.ptp_seq, kind, verdict, cfg, ended=ended,
                                        ptp_src=frame.ptp_src)
        desc["RCT"] = 0
        events.setdefault("NO_TRAILER", 0)
        return desc, events
    other = 1 - port
    desc = fm.base_desc(port, hdr, cfg)
    events = dict.fromkeys(EVENTS, 0)
    mc = fm.multicast(hdr["DA"])
    to_node = cfg.to_node(hdr["DA"])
    unicast_to_node = to_node and not mc
    if m in (DANH, DANP):
        address_ok = mc or to_node
    else:
        address_ok = not unicast_to_node
    own_net = m == REDBOX_PRP and (hdr["PATH"] >> 1) == mode.netid
    deliver = address_ok and not hdr["SUP"] and not own_net and cfg.enabled(fm.PORT_IL)
    may_forward = m != DANP and not unicast_to_node and cfg.enabled(other)
    host_copy = (hdr["PTP"] or hdr["SUP"] or kind == "pdelay") and cfg.enabled(fm.PORT_HOST)
    host_new = m in (REDBOX_SAN, REDBOX_PRP, QUADBOX) and unicast_to_node and not hdr["PTP"] and not hdr["SUP"] \
        and cfg.enabled(fm.PORT_HOST)
    dest = 0
    rct = 0
    bad = bool(ended)
    if kind == "pdelay":
        dest = (1 << fm.PORT_HOST) if host_copy else 0
    elif kind == "untagged":
        events["UNTAGGED"] = 1
    elif kind == "own":
        events["OWN"] = 1
    elif kind == "prp" and not looked_up(frame):
        if not bad:
            dest = ((1 << fm.PORT_IL) if deliver else 0) | ((1 << fm.PORT_HOST) if host_copy else 0)
    elif kind == "lookup" and not looked_up(frame):
        # a DANP tagged frame that ended bad or too long takes no LOOKUP and goes nowhere
        pass
    elif kind in ("lookup", "prp"):
        code, forward, wait_port, wait_gen = verdict
        counted = not (ended and ended & fm.STAT_RUNT)
        events["UNIQUE"] = int(counted and code == fm.VD_NEW)
        events["DUPLICATE"] = int(counted and code == fm.VD_DUP)
        events["STALE"] = int(counted and code == fm.VD_STALE)
        events["SUPPRESSED"] = int(counted and not forward and m != DANP)
        if kind == "prp":
            rct = 1
            desc["SEQ"] = frame.rct["seq"]
        if not bad:
            if forward and may_forward:
                dest |= 1 << other
            if code in (fm.VD_NEW, fm.VD_DEFER) and deliver:
                dest |= 1 << fm.PORT_IL
            if host_copy or (host_new and code in (fm.VD_NEW, fm.VD_DEFER)):
                dest |= 1 << fm.PORT_HOST
            # the held copy: the interlink copy, or the host copy of a unicast to the node
            if code == fm.VD_DEFER and (deliver or host_new):
                desc.update(HOLD=1, HOLD_PORT=wait_port, HOLD_GEN=wait_gen)
    desc["DEST"] = dest
    desc["RCT"] = rct
    desc["META"] = int(bool(dest & (1 << fm.PORT_HOST)) or bool(hdr["PTP"]))
    desc["PTP_SEQ"] = frame.ptp_seq if hdr["PTP"] else 0
    desc["PTP_SRC"] = frame.ptp_src if hdr["PTP"] else 0
    return desc, events


def delivery_port(mode, frame, desc):
    """The copy that delivers a looked-up frame once: the interlink copy, or
    in the RedBox and QuadBox modes the host copy of a unicast to the node."""
    if desc["DEST"] & (1 << fm.PORT_IL):
        return fm.PORT_IL
    hdr = frame.hdr
    unicast_to_node = frame.cfg.to_node(hdr["DA"]) and not fm.multicast(hdr["DA"])
    if mode.mode in (REDBOX_SAN, REDBOX_PRP, QUADBOX) and unicast_to_node and not hdr["PTP"] and not hdr["SUP"] \
            and desc["DEST"] & (1 << fm.PORT_HOST):
        return fm.PORT_HOST
    return None


def ring_fate(mode, frame):
    """fate_ok: intact, and its delivery copy admitted where it had one."""
    port = delivery_port(mode, frame, frame.decision)
    return frame.status == 0 and not (port is not None and (frame.adm_drop >> port) & 1)


def lan_end_events(mode, port, frame):
    """WRONG_LAN and NO_TRAILER of a DANP frame, counted at its end."""
    events = dict.fromkeys(EVENTS, 0)
    if mode.mode != DANP or frame.kind != "prp" or frame.status:
        return events
    if frame.rct is None:
        events["NO_TRAILER"] = 1
    elif frame.rct["lan"] != LAN_ID[port]:
        events["WRONG_LAN"] = 1
    return events


def il_plan(mode, frame):
    """How an interlink frame is handled: 'trailer' or 'tagged' take a LOOKUP."""
    hdr = frame.hdr
    good = frame.status == 0 and not hdr["SHORT"]
    if mode.mode == REDBOX_PRP and good and frame.rct is not None:
        return "trailer"
    if mode.mode == QUADBOX and good and hdr["HSR"]:
        return "tagged"
    return "plain"


def il_decision(mode, frame, cfg, verdict_code=None, settle_ok=None):
    """Expected interlink descriptor and events. verdict_code and settle_ok
    are those of the frame's LOOKUP, where it had one."""
    hdr = frame.hdr
    m = mode.mode
    plan = il_plan(mode, frame)
    desc = fm.il_decision(hdr, frame.ptp_seq, frame.status, frame.length, cfg, ptp_src=frame.ptp_src)
    events = dict.fromkeys(EVENTS, 0)
    good = frame.status == 0 and not hdr["SHORT"]
    tag_new = plan != "tagged" and not (m == DANP and hdr["PTP"])
    desc.update(TAG_NEW=int(tag_new), SEQ_NEW=int(tag_new and plan != "trailer"), RCT=0)
    if m == QUADBOX and not hdr["HSR"]:
        desc["DEST"] = 0
        events["UNTAGGED"] = int(not hdr["SHORT"])
    if m == REDBOX_PRP and good and frame.rct is None and not hdr["PTP"] and not hdr["PDELAY"]:
        events["NO_TRAILER"] = 1
    if plan == "trailer":
        desc.update(SEQ=frame.rct["seq"], PATH=(mode.netid << 1) | mode.redbox_lan, RCT=1)
        events["WRONG_LAN"] = int(frame.rct["lan"] != mode.box_lan)
    elif plan == "tagged":
        desc.update(SEQ=hdr["SEQ"], PATH=hdr["PATH"])
    if plan != "plain":
        send = verdict_code == fm.VD_NEW or (verdict_code == fm.VD_DEFER and settle_ok == 0)
        if not send:
            desc["DEST"] = 0
        if verdict_code == fm.VD_DEFER:
            events["UNIQUE" if settle_ok == 0 else "DUPLICATE"] += 1
        else:
            events["UNIQUE"] = int(verdict_code == fm.VD_NEW)
            events["DUPLICATE"] = int(verdict_code == fm.VD_DUP)
            events["STALE"] = int(verdict_code == fm.VD_STALE)
    return desc, events


def host_decision(mode, frame, cfg):
    desc = fm.host_decision(frame.side, frame.status, frame.length, cfg)
    if mode.mode == DANP and frame.side["redundant"] and frame.host_ptp:
        desc.update(TAG_NEW=0, SEQ_NEW=0)
    desc["RCT"] = 0
    return desc
