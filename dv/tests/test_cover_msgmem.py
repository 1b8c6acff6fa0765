# =============================================================================
# test_cover_msgmem.py : an iteration that fills the message memory
# =============================================================================
"""tol_msgmem with an iteration of exactly MSG_WORDS slots, so the read-ahead
fetches the last word pair and wraps, checked by the scoreboard of
``test_msgmem``.
"""

import test_msgmem as msgmem
from test_msgmem import binary  # noqa: F401  (fixture)

# W 12 times 32 groups of three slots is 1,152 slots, the MSG_WORDS of the
# full-size instance and the most a table may use (section 9.5 of the
# interface specification).
SETTINGS = dict(seed=31, rows=[8] * 32, w=12, data_slots=[2] * 32, iterations=2)


def test_cover_msgmem_full_memory(binary):  # noqa: F811
    case, total = msgmem.make_case("cover_full_memory", **SETTINGS)
    assert total == msgmem.FULL.msg_words, total
    msgmem.check_case(binary, "cover_full_memory", SETTINGS)
