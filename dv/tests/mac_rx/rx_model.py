# =============================================================================
# rx_model.py : receive MAC reference model over an XGMII cycle list
# =============================================================================
"""Written from the receive rules of the MAC datasheet (doc/mac.rst).

Input: per-cycle XGMII words and per-cycle enable, and the time and raw
values of every cycle.  Output: the frames expected on the stream, with
status bits, timestamps and the counter events.
"""
import zlib

from xgmii_util import IDLE, LANE_OFFSET, START, TERM, raw_add, time_add

STAT_FCS, STAT_RUNT, STAT_OVERSIZE, STAT_XGMII, STAT_TRUNC = 1, 2, 4, 8, 16
MIN_LEN = 64


class RxFrame:
    def __init__(self, data, status, ts, raw, start_cycle):
        self.data = data
        self.status = status
        self.ts = ts
        self.raw = raw
        self.start_cycle = start_cycle

    def __repr__(self):
        return "RxFrame(len=%d status=%#x start=%d)" % (len(self.data), self.status, self.start_cycle)


def run_model(words, enable, times, raws, max_len, latency):
    """Return (frames, events) for a cycle list of (data, ctrl) words.

    max_len is one value, or a list of the cfg_max_len of every cycle. A frame
    is handled wholly with the value of the cycle in which its Start is on the
    pins."""
    max_lens = max_len if isinstance(max_len, (list, tuple)) else [max_len] * len(words)
    lanes = []
    for cycle, (data, ctl) in enumerate(words):
        for lane in range(4):
            lanes.append(((data >> (8 * lane)) & 0xFF, (ctl >> lane) & 1, cycle, lane))

    # the highest Start of a cycle is the one that can open a frame
    top_start = {}
    for i, (b, c, cycle, lane) in enumerate(lanes):
        if c and b == START:
            top_start[cycle] = i

    frames = []
    events = {"frame": 0, "fcs": 0, "runt": 0, "oversize": 0, "preamble": 0, "xgmii": 0}
    i = 0
    n = len(lanes)

    def finish(data, status, ts, raw, start_cycle):
        frames.append(RxFrame(bytes(data), status, ts, raw, start_cycle))
        events["frame"] += 1
        events["fcs"] += bool(status & STAT_FCS)
        events["runt"] += bool(status & STAT_RUNT)
        events["oversize"] += bool(status & STAT_OVERSIZE)
        events["xgmii"] += bool(status & STAT_XGMII)

    while i < n:
        b, c, cycle, lane = lanes[i]
        if not (c and b == START and top_start.get(cycle) == i):
            i += 1
            continue
        if not enable[cycle]:
            i += 1
            continue
        start_cycle, start_lane = cycle, lane
        max_len = max_lens[start_cycle]

        # preamble and SFD
        j = i + 1
        bad = False
        for k in range(7):
            if j + k >= n:
                return frames, events
            pb, pc, _, _ = lanes[j + k]
            want = 0xD5 if k == 6 else 0x55
            if pc or pb != want:
                bad = True
                bad_at = j + k
                break
        if bad:
            events["preamble"] += 1
            # a bad byte that is itself the top Start of its cycle opens the next frame
            i = bad_at if (lanes[bad_at][1] and lanes[bad_at][0] == START) else bad_at + 1
            continue
        sfd = lanes[j + 6]
        ts = time_add(times[sfd[2]], LANE_OFFSET[sfd[3]] - latency)
        raw = raw_add(raws[sfd[2]], LANE_OFFSET[sfd[3]] - latency)

        # data bytes up to the first Terminate or Start
        j += 7
        body = []
        errors = False
        end_kind = None
        while j < n:
            db, dc, dcycle, _ = lanes[j]
            if dc and db in (TERM, START):
                end_kind = "term" if db == TERM else "start"
                break
            if dc and len(body) < max_len:
                errors = True
            body.append(db)
            j += 1
        if end_kind is None:
            return frames, events

        oversize_cycle = start_cycle + 4 + (max_len - 5) // 4
        if end_kind == "term":
            length = len(body)
            if length <= 4:
                events["runt"] += 1
            elif length > max_len:
                finish(body[:max_len - 4], STAT_OVERSIZE | (STAT_XGMII if errors else 0), ts, raw, start_cycle)
            else:
                good = zlib.crc32(bytes(body[:-4])) == int.from_bytes(bytes(body[-4:]), "little")
                status = (0 if good else STAT_FCS) | (STAT_RUNT if length < MIN_LEN else 0)
                status |= STAT_XGMII if errors else 0
                finish(body[:-4], status, ts, raw, start_cycle)
            i = j + 1
        else:
            age = dcycle - start_cycle
            if dcycle >= oversize_cycle:
                finish(body[:max_len - 4], STAT_OVERSIZE | (STAT_XGMII if errors else 0), ts, raw, start_cycle)
            elif age <= 3:
                events["xgmii"] += 1
            else:
                finish(body[:4 * (age - 3)], STAT_XGMII | STAT_TRUNC, ts, raw, start_cycle)
            i = j
    return frames, events


def idle_word():
    return (IDLE * 0x01010101, 0xF)
