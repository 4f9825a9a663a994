# =============================================================================
# test_fwd_model.py : self-tests of the request and interlink timing rules
# =============================================================================
import fwd_model as fm


# -----------------------------------------------------------------------------
# Request arrival
# -----------------------------------------------------------------------------
def test_header_request_follows_its_header_when_nothing_waits():
    assert fm.header_request_cycle(100) == 101
    assert fm.header_request_cycle(100, fate=60, decision=70) == 101


def test_header_request_waits_for_the_previous_fate():
    assert fm.header_request_cycle(100, fate=109, decision=98) == 109
    assert fm.header_request_cycle(100, fate=101) == 101


def test_header_request_waits_for_the_previous_decision():
    assert fm.header_request_cycle(100, fate=90, decision=104) == 105


def test_lan_request_at_the_end_unless_the_last_one_is_held():
    assert fm.lan_request_cycle(200) == 201
    assert fm.lan_request_cycle(200, verdict=150) == 201
    assert fm.lan_request_cycle(200, verdict=203) == 205
    assert fm.lan_request_cycle(200, with_header=True) == 202


def test_interlink_request_two_cycles_after_the_end():
    assert fm.il_request_cycle(300) == 302
    assert fm.il_request_cycle(300, take=301) == 302
    assert fm.il_request_cycle(300, take=305) == 306


# -----------------------------------------------------------------------------
# Interlink decisions
# -----------------------------------------------------------------------------
def test_plain_interlink_frame_decided_by_two_cycles_after_its_end():
    assert fm.il_decision_cycle(400) == 402
    assert fm.il_decision_cycle(400, previous=398) == 406


def test_looked_up_interlink_frame_waits_for_its_outcome():
    # verdict or settlement in cycle 420, previous decision long before
    assert fm.il_decision_cycle(400, ready=420, previous=350) == 422
    # a settled later frame still waits for the spacing behind the one before it
    assert fm.il_decision_cycle(400, ready=405, previous=419) == 427


# -----------------------------------------------------------------------------
# DANP lookups final at issue
# -----------------------------------------------------------------------------
def test_danp_lookup_only_for_good_frames_with_a_key():
    assert fm.danp_final_lookup(True, False, True)
    assert fm.danp_final_lookup(True, True, False)
    assert not fm.danp_final_lookup(True, False, False)
    assert not fm.danp_final_lookup(False, False, True)
    assert not fm.danp_final_lookup(False, True, False)


def test_danp_tagged_frame_longer_than_stated_takes_no_lookup():
    assert not fm.danp_final_lookup(True, True, False, length_error=True)


# -----------------------------------------------------------------------------
# Peer-delay address
# -----------------------------------------------------------------------------
def pdelay_address_header(tagged, ptp):
    return {"SHORT": 0, "PDELAY": 1, "HSR": int(tagged), "SA": 0x02CC00000001, "DA": fm.MAC_PDELAY,
            "VLAN": 0, "PCP": 0, "SEQ": 5 if tagged else 0, "PTP": int(ptp), "SUP": 0, "PTP_TYPE": 2 if ptp else 0,
            "PTP_DOMAIN": 0, "TWO_STEP": 0, "PATH": 0}


def test_untagged_peer_delay_frame_goes_to_the_host_only():
    cfg = fm.Config()
    hdr = pdelay_address_header(tagged=False, ptp=True)
    kind = fm.ring_kind(hdr, 68, cfg)
    desc, events = fm.ring_decision(fm.PORT_A, hdr, 0, kind, None, cfg)
    assert kind == "pdelay" and desc["DEST"] == 1 << fm.PORT_HOST and not events["UNTAGGED"]


def test_tagged_frame_to_the_peer_delay_address_is_an_hsr_frame():
    cfg = fm.Config()
    new = (fm.VD_NEW, True, 0, 0)
    for ptp in (False, True):
        hdr = pdelay_address_header(tagged=True, ptp=ptp)
        kind = fm.ring_kind(hdr, 70, cfg)
        desc, events = fm.ring_decision(fm.PORT_A, hdr, 0, kind, new, cfg)
        wanted = 1 << fm.PORT_B | 1 << fm.PORT_IL | (1 << fm.PORT_HOST if ptp else 0)
        assert kind == "lookup" and desc["DEST"] == wanted and events["UNIQUE"] == 1
