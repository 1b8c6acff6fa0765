# ======================================================================# conftest.py : known issues, marked as strict expected failures
# ======================================================================"""Every test listed here fails on the design as it stands.

It stays in the suite and runs in CI as a strict expected failure, so a fix
shows up as an unexpected pass. The same list is in the README's known-issue
table.
"""

import pytest

KNOWN_ISSUES = {
    "test_noise_read.py::test_one_type_stream_wait":
        "a read of the noise copy in use waits as long as beats of its type follow "
        "back to back, so rounds of one type only hold it past the bound of section 9.3",
    "test_top_modes.py::test_degenerate_seed[2]":
        "from Verilator initial state 2 a RAM wrapper address-range assertion "
        "of the engine graph tables fires in the first reset cycle "
        "(tol_ram_1r1w a_rd_addr_range, g_row[31]), so the run stops before "
        "reset ends",
}


def pytest_collection_modifyitems(config, items):
    for item in items:
        for key, reason in KNOWN_ISSUES.items():
            if item.nodeid.endswith(key):
                item.add_marker(pytest.mark.xfail(reason=reason, strict=True))
