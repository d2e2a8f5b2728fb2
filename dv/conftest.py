import pytest


def pytest_addoption(parser):
    parser.addoption("--slow", action="store_true", help="also run the tests marked slow")


def pytest_configure(config):
    config.addinivalue_line("markers", "slow: long top-level test, run by make test-slow")


def pytest_itemcollected(item):
    if "slow" in item.keywords and not item.config.getoption("--slow"):
        item.add_marker(pytest.mark.skip(reason="slow: run by make test-slow"))
