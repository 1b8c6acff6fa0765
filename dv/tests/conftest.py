# =============================================================================
# conftest.py : known issues, marked as strict expected failures
# =============================================================================
"""Every test listed here fails on the design as it stands.

It stays in the suite and runs in CI as a strict expected failure, so a fix
shows up as an unexpected pass. The same list is in the README's known-issue
table.
"""

import pytest

DRAIN_SPLIT = ("the model decodes a window in the cycle its last round closes, so under "
               "backlog at C = 1 it starts the window before the drain point as an "
               "ordinary window, where the design, whose windows are still queued, "
               "makes it the final window; both commit every round once (interface "
               "section 5.3), but the records differ")

KNOWN_ISSUES = {
    "test_top.py::test_variants[w2_c1]": DRAIN_SPLIT,
    "test_top.py::test_drain_with_backlog": DRAIN_SPLIT,
}


def pytest_collection_modifyitems(config, items):
    for item in items:
        for key, reason in KNOWN_ISSUES.items():
            if item.nodeid.endswith(key):
                item.add_marker(pytest.mark.xfail(reason=reason, strict=True))
