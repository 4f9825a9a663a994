# =============================================================================
# test_switch_seq_model.py : self-tests of the sequence-number check
# =============================================================================
import switch_model as sm


def run(copies, first=0xFFFE, taken=4, all_used=True):
    errors = []
    sm.check_sequence(copies, first, taken, errors, "t", all_used)
    return errors


def test_good_numbering_across_wrap():
    copies = {
        0: [(0, 10, 0xFFFE), (1, 40, 0xFFFE)],
        1: [(1, 20, 0xFFFF), (0, 30, 0xFFFF)],
        2: [(0, 50, 0x0000), (1, 55, 0x0000)],
        3: [(1, 60, 0x0001)],
    }
    assert run(copies) == []


def test_copies_differ():
    copies = {0: [(0, 10, 0xFFFE), (1, 40, 0xFFFF)], 1: [(1, 50, 0x0000), (0, 60, 0x0000)]}
    errors = run(copies, taken=3, all_used=False)
    assert any("sequence numbers" in e for e in errors)


def test_stale_number_reused():
    # a discarded frame's number carried again by a later frame at ring A
    copies = {0: [(1, 10, 0xFFFE)], 1: [(0, 30, 0xFFFE), (1, 31, 0xFFFF)]}
    errors = run(copies, taken=2)
    assert any("carried by frames 0 and 1" in e for e in errors)


def test_numbers_fall_at_the_first_port():
    copies = {0: [(0, 10, 0xFFFF), (1, 40, 0xFFFF)], 1: [(0, 30, 0xFFFE), (1, 50, 0xFFFE)]}
    errors = run(copies, taken=2)
    assert any("ahead of frame" in e for e in errors)
    assert len(errors) == 1


def test_number_never_drawn_and_unused_draws():
    assert any("never drawn" in e for e in run({0: [(0, 10, 0x0005), (1, 12, 0x0005)]}, taken=2))
    assert any("2 numbers drawn, 1 carried" in e for e in run({0: [(0, 10, 0xFFFE)]}, taken=2))
    assert run({0: [(0, 10, 0xFFFE)]}, taken=2, all_used=False) == []
