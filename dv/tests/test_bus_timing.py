"""Top-level tests of the APB error response and the role output."""

from test_top import run_top


def test_pslverr_timing():
    run_top("top_bus_timing", "lor_reduced.f", "top_reduced", testcase="pslverr_timing")


def test_role_output():
    run_top("top_bus_timing", "lor_reduced.f", "top_reduced", testcase="role_output")
