# =============================================================================
# test_cover_csr.py : records without boundary words and a flush mid-record
# =============================================================================
"""Records of ``tol_commit`` through tb_csr for codes without checks of one
type or of both, and a flush while a window's words are collected, each
against the record of section 7 that ``test_csr_unit`` builds.
"""

import random

import pytest

import test_csr_unit as csr
from test_csr_unit import binary  # noqa: F401  (fixture)

# =============================================================================
# Records without boundary words
# =============================================================================
# M of a type may be 0 (section 9.5 of the interface specification), and its record then has no boundary flip
# beats, so the sections after the net corrections are skipped.
GEOMETRIES = [
    ("no_x_checks", dict(m_x=0, m_z=60, k_x=12, k_z=7)),
    ("no_checks", dict(m_x=0, m_z=0, k_x=12, k_z=7)),
    ("no_z_checks", dict(m_x=72, m_z=0, k_x=12, k_z=7)),
]


def start_stream(script, tables, model, geometry):
    csr.write_masks(script, tables, model, model.new_masks())
    csr.stage_geometry(script, n=model.n, g_x=4, g_z=4, w=12, c=6, **geometry)
    script.write(csr.CRC_EXPECT, tables.crc_value())
    script.write(csr.CTRL, csr.SWAP)
    tables.swap_attempt(True)
    script.idle(10)
    script.read(csr.STATUS, csr.status_word(tables_valid=1), what="tables active")
    script.write(csr.CTRL, csr.ENABLE)


@pytest.mark.parametrize("name, geometry", GEOMETRIES, ids=[name for name, _ in GEOMETRIES])
def test_cover_record_without_checks(binary, name, geometry):  # noqa: F811
    script = csr.Script()
    tables = csr.Tables()
    script.reset()
    script.set("grant_mode", 1)
    script.set("noise_delay", 1)
    model = csr.CommitModel(n=144, m=(geometry["m_x"], geometry["m_z"]),
                            k=(geometry["k_x"], geometry["k_z"]), rng=random.Random(41))
    start_stream(script, tables, model, geometry)

    csr.commit_window(script, model, 0, committed=6)
    csr.commit_window(script, model, 1, committed=2, conv=(0, 1))
    script.read(csr.WINDOWS, 2, what="WINDOWS from the records")

    failures, _ = csr.run(binary, f"cover_{name}", script)
    assert not failures, "\n".join(failures)


# =============================================================================
# Flush while a record is collected
# =============================================================================
def test_cover_flush_while_collecting(binary):  # noqa: F811
    """A flush in the middle of a window's words drops that window's record."""
    script = csr.Script()
    tables = csr.Tables()
    script.reset()
    script.set("grant_mode", 1)
    script.set("noise_delay", 1)
    geometry = dict(m_x=72, m_z=60, k_x=12, k_z=7)
    model = csr.CommitModel(n=144, m=(72, 60), k=(12, 7), rng=random.Random(43))
    start_stream(script, tables, model, geometry)
    csr.commit_window(script, model, 0, committed=3)

    # header and half the words, then a flush
    words, _ = model.window(4)
    script.add("hdr 1 101 4 7 0 1 32 b 15 1 2 1 1 0 0 0 0")
    script.expect(lambda line: None if line.startswith("H ") else "header", "window 1 header")
    for typ, meas, round_, index, value in words[:len(words) // 2]:
        script.add(f"word {typ:x} {meas:x} {round_:x} {index:x} {value:x}")
    script.write(csr.CTRL, csr.ENABLE | csr.FLUSH)
    script.write(csr.CTRL, csr.ENABLE)
    model.flush()

    # the next stream starts from window 0 with a cleared frame
    csr.commit_window(script, model, 0, committed=5)
    script.read(csr.WINDOWS, 2, what="WINDOWS counts records sent, not the dropped one")

    failures, _ = csr.run(binary, "cover_flush_collecting", script)
    assert not failures, "\n".join(failures)
