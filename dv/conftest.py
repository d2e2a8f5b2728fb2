import pytest


def pytest_addoption(parser):
    parser.addoption("--slow", action="store_true", help="also run the tests marked slow")


def pytest_configure(config):
    config.addinivalue_line("markers", "slow: long top-level test, run by make test-slow")


def pytest_itemcollected(item):
    if "slow" in item.keywords and not item.config.getoption("--slow"):
        item.add_marker(pytest.mark.skip(reason="slow: run by make test-slow"))


def rank(item):
    if item.get_closest_marker("skip"):
        return 4
    if item.path.name.startswith("test_top_"):
        return 2
    if "unit" in item.path.relative_to(item.config.rootpath).parts:
        return 1
    return 3


def pytest_collection_modifyitems(config, items):
    # Long items go first and the short model checks last, so that no worker is left with a
    # long item at the end. The first top-level item starts the default build while the
    # other workers take the unit benches. The first item of every other top-level test
    # function comes next, so that the reduced and narrow builds start early too. The order
    # is the same in every worker, as xdist requires.
    order = {}
    functions = set()
    for index, item in enumerate(items):
        group = rank(item)
        function = (item.path, item.originalname)
        if group == 2 and function not in functions:
            functions.add(function)
            group = 0 if len(functions) == 1 else 1.5
        order[id(item)] = (group, index)
    items.sort(key=lambda item: order[id(item)])
