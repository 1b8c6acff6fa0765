# =============================================================================
# test_ingest_cover.py : directed tol_ingest streams for rare cover points
# =============================================================================
"""tol_ingest streams that reach cover points the random streams miss.

Every stream runs on tb_ingest against the ingest model of
test_frontend_unit, which checks every round, beat, close and fault counter.
"""

from test_frontend_unit import IngestStream, run_ingest

WRAP_PLUS = 0x1000
WRAP_MINUS = 0xF000


def test_ingest_wrap_codes(tmp_path):
    """Codes +4096 and -4096 on every lane wrap to the same sample."""
    stream = IngestStream(13, 6, 5, seed=41)
    for r in range(3):
        beats = stream.round_beats(r)
        for number, beat in enumerate(beats):
            beat["samples"] = [WRAP_MINUS if (lane + number + r) % 2 else WRAP_PLUS
                               for lane in range(8)]
        stream.send(beats)
    stream.idle(20)
    assert run_ingest(tmp_path, stream) == 3


def test_ingest_round_all_clipped(tmp_path):
    """A complete round whose every sample is clipped, between clean rounds."""
    stream = IngestStream(13, 6, 5, seed=42)
    stream.send(stream.round_beats(0))
    stream.send(stream.round_beats(1, clip_rate=1.0))
    stream.send(stream.round_beats(2))
    stream.idle(20)
    assert run_ingest(tmp_path, stream) == 3
    assert stream.model.faults["CLIPPED"] > 0


def test_ingest_tag_bit_beyond_gap(tmp_path):
    """A beat with one high tag bit flipped is held, then dropped by the open round."""
    stream = IngestStream(30, 17, 9, seed=43, gap=4, confirm=2, interval=10, burst=15)
    beats = stream.round_beats(0x100)
    stream.send(beats[:3])
    corrupted = dict(beats[3])
    corrupted["tag"] = 0x100 ^ 0x400
    stream.step(corrupted)
    stream.send(beats[3:])
    stream.send(stream.round_beats(0x101))
    stream.idle(20)
    assert run_ingest(tmp_path, stream) == 2
    assert stream.model.faults["CORRUPT_TAG"] >= 1


def test_ingest_late_across_skipped_tag(tmp_path):
    """Round t+2 opens across the skipped tag t+1, then beats of t+1 arrive late."""
    stream = IngestStream(13, 6, 5, seed=44, gap=4, confirm=2, interval=10, burst=15)
    stream.send(stream.round_beats(0x200))
    opened = stream.round_beats(0x202)
    stream.send(opened[:2])
    stream.step(stream.make_beat(0x201, 0, 8))
    stream.send(opened[2:])
    stream.step(stream.make_beat(0x201, 1, 0))
    stream.send(stream.round_beats(0x203))
    stream.idle(20)
    assert run_ingest(tmp_path, stream) == 4
    faults = stream.model.faults
    assert faults["MISSING"] == 1 and faults["LATE"] == 2
    assert [rnd.tag for rnd in stream.model.trace] == [0x200, 0x201, 0x202, 0x203]


def test_ingest_tag_every_beat(tmp_path):
    """A tag that advances on every beat opens no round, at the start of a stream and later."""
    stream = IngestStream(13, 6, 5, seed=45, gap=4, confirm=2, idle=12, interval=10, burst=15)
    beat = stream.make_beat
    positions = [(typ, 8 * number) for typ in range(2)
                 for number in range(stream.model.beats_per_type(typ))]
    for step, (typ, index) in enumerate(positions):
        stream.step(beat(0x500 + step, typ, index))
    assert stream.model.trace == []
    stream.send(stream.round_beats(0x600))
    stream.send(stream.round_beats(0x601))
    before = len(stream.model.trace)
    for step, (typ, index) in enumerate(positions):
        stream.step(beat(0x602 + step, typ, index))
    assert len(stream.model.trace) == before
    stream.idle(20)
    assert run_ingest(tmp_path, stream) == 2
    assert stream.model.faults["CORRUPT_TAG"] == 2 * len(positions)
    assert stream.model.faults["MISSING"] == 0
