# =============================================================================
# test_suite_lists.py : self-test of the checker lists of the suites
# =============================================================================
import glob
import os
import re
import subprocess

import pytest

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
TOP_RTL = "rtl/tm_hsr_engine.f"
TOP_CHECKERS = "dv/checkers/tm_top_chk.f"


# -----------------------------------------------------------------------------
# Helpers
# -----------------------------------------------------------------------------
def read_config(path):
    """TOP and the file lists of a suite.cfg, as the suite runner sources it."""
    script = 'TOP=""; FILELISTS=""; . "$1" || exit 1; echo "$TOP"; echo "$FILELISTS"'
    proc = subprocess.run(["bash", "-c", script, "-", path], stdout=subprocess.PIPE, stderr=subprocess.PIPE, text=True)
    assert proc.returncode == 0, "%s cannot be read: %s" % (path, proc.stderr)
    lines = proc.stdout.splitlines()
    assert len(lines) == 2, "%s gives no TOP and FILELISTS" % path
    return lines[0].strip(), lines[1].split()


def top_suites_without_checkers(tests_dir):
    """Top-level suites that build the top without its checker list, and the count of top-level suites."""
    missing = []
    count = 0
    for config in sorted(glob.glob(os.path.join(tests_dir, "top_*", "suite.cfg"))):
        top, filelists = read_config(config)
        if top != "tm_hsr_engine" and TOP_RTL not in filelists:
            continue
        count += 1
        if TOP_CHECKERS not in filelists:
            missing.append(os.path.basename(os.path.dirname(config)))
    return missing, count


# -----------------------------------------------------------------------------
# The repository's suites
# -----------------------------------------------------------------------------
def test_every_top_suite_builds_the_checkers():
    missing, count = top_suites_without_checkers(os.path.join(ROOT, "dv", "tests"))
    assert count >= 20, "only %d top-level suites found" % count
    assert not missing, "top-level suites without %s: %s" % (TOP_CHECKERS, ", ".join(missing))


def test_checker_list_names_every_bound_checker():
    with open(os.path.join(ROOT, TOP_CHECKERS)) as handle:
        listed = {line.strip() for line in handle if line.strip() and not line.startswith("#")}
    bound = set()
    for path in glob.glob(os.path.join(ROOT, "dv", "checkers", "*_chk.sv")):
        with open(path) as handle:
            if re.search(r"^bind\s", handle.read(), re.MULTILINE):
                bound.add(os.path.basename(path))
    assert len(bound) >= 20, "only %d bound checkers found" % len(bound)
    assert not bound - listed, "checkers missing from %s: %s" % (TOP_CHECKERS, ", ".join(sorted(bound - listed)))
    for name in listed:
        assert os.path.exists(os.path.join(ROOT, "dv", "checkers", name)), "%s lists no file %s" % (TOP_CHECKERS,
                                                                                                  name)


# -----------------------------------------------------------------------------
# The check itself
# -----------------------------------------------------------------------------
def write_suite(base, name, top, filelists):
    folder = base / name
    folder.mkdir()
    (folder / "suite.cfg").write_text('TOP=%s\nFILELISTS="%s"\nMODULES="test_%s"\n' % (top, filelists, name))


def test_suite_without_checkers_is_found(tmp_path):
    write_suite(tmp_path, "top_with", "tm_hsr_engine", "%s %s" % (TOP_RTL, TOP_CHECKERS))
    write_suite(tmp_path, "top_without", "tm_hsr_engine", "%s dv/checkers/tm_cover_top.f" % TOP_RTL)
    write_suite(tmp_path, "top_wrapped", "tb_pair", TOP_RTL)
    write_suite(tmp_path, "top_other", "tm_switch", "rtl/tm_switch.f")
    missing, count = top_suites_without_checkers(str(tmp_path))
    assert count == 3
    assert missing == ["top_without", "top_wrapped"]


def test_unreadable_config_fails(tmp_path):
    folder = tmp_path / "top_broken"
    folder.mkdir()
    (folder / "suite.cfg").write_text('FILELISTS="unterminated\n')
    with pytest.raises(AssertionError):
        top_suites_without_checkers(str(tmp_path))
