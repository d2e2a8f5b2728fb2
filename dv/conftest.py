import pytest


def pytest_collection_modifyitems(items):
    # top-level tests of one build share a worker, so each build is compiled once
    for item in items:
        if item.path.name.startswith("test_top_"):
            build = "default"
            if hasattr(item, "callspec"):
                build = item.callspec.params.get("build", build)
            item.add_marker(pytest.mark.xdist_group(f"top_{build}"))
