import ast
import os
import re
import sys
import xml.etree.ElementTree as ElementTree
from pathlib import Path

import pytest

from model import records as rec

# small enough that a boot watchdog test runs in reasonable time
BOOT_WATCHDOG_CYCLES = 50_000

DEFAULT = {"BOOT_WATCHDOG_CYCLES": BOOT_WATCHDOG_CYCLES}
REDUCED = {**DEFAULT, "ONLINE_EN": 0, "REPAIR_EN": 0, "OSC_EN": 0}
# every option of the default build, with the row field of the repair words wider than the macros
NARROW_ADDRESS_WIDTH = rec.NARROW_BUILD.address_width
NARROW = {**DEFAULT, "MEM_ADDR_WIDTH": NARROW_ADDRESS_WIDTH}
BUILDS = {
    "default": (DEFAULT, rec.DEFAULT_BUILD),
    "reduced": (REDUCED, rec.REDUCED_BUILD),
    "narrow": (NARROW, rec.NARROW_BUILD),
}


def current():
    """Options of the build that the running simulation was made from, as the model holds them."""
    _, build = BUILDS[os.environ.get("MBST_BUILD", "default")]
    return build


def cocotb_tests(module):
    """Names of the cocotb tests of a module, in source order."""
    tree = ast.parse(Path(module).read_text())
    return [
        node.name
        for node in tree.body
        if isinstance(node, ast.AsyncFunctionDef)
        and any(ast.unparse(decorator).startswith("cocotb.test") for decorator in node.decorator_list)
    ]


def items(module, together=(), slow=()):
    """One pytest parameter per cocotb test of a module, so that xdist spreads them over workers.

    Each group in `together` runs in one simulation because its tests share results, and the
    tests named in `slow` are marked for make test-slow."""
    groups = [list(group) for group in together]
    grouped = {name for group in groups for name in group}
    groups += [[name] for name in cocotb_tests(module) if name not in grouped]
    return [
        pytest.param(group, id=group[0], marks=[pytest.mark.slow] if set(group) & set(slow) else [])
        for group in groups
    ]


def variants(module, name):
    """Names that cocotb gives the variants of a parametrized test, or the test's own name."""
    module = Path(module)
    sys.path.insert(0, str(module.parent))
    try:
        loaded = __import__(module.stem)
    finally:
        sys.path.remove(str(module.parent))
    test = getattr(loaded, name)
    if hasattr(test, "generate_tests"):
        return [variant.name for variant in test.generate_tests()]
    return [name]


def variant_items(module):
    """One item for each test and each variant of a parametrized test, so that the workers
    share them."""
    return [pytest.param(name, id=name.replace("/", "-"))
            for item in items(module) for name in variants(module, item.values[0][0])]


def run_variant(module, case, seed):
    """Run an item of variant_items."""
    if "/" in case:
        run_case(module, case, seed=seed)
    else:
        run(module, seed=seed, tests=[case])


def run(module, build="default", seed=1, tests=None):
    """Run a cocotb module on a top-level build, or only the named tests of it with all their
    parametrized variants.

    A filter that matches no test passes in cocotb, so the results file is read back and every
    name must have run."""
    import runner

    parameters, _ = BUILDS[build]
    env = {"MBST_BUILD": build}
    if tests:
        env["COCOTB_TEST_FILTER"] = r"\.(" + "|".join(re.escape(name) for name in tests) + r")(/.*)?$"
    folder = runner.run([module], parameters=parameters, name=f"top/{build}", seed=seed, env=env)
    if tests:
        ran = tests_run(folder)
        missing = [name for name in tests if not any(test.split("/")[0] == name for test in ran)]
        assert not missing, f"cocotb ran {sorted(ran)}, not {missing}"


def run_case(module, case, build="default", seed=1):
    """Run one variant of a parametrized cocotb test, named as cocotb names it (test/arg=value)."""
    import runner

    parameters, _ = BUILDS[build]
    env = {"MBST_BUILD": build, "COCOTB_TEST_FILTER": r"\." + re.escape(case) + "$"}
    folder = runner.run([module], parameters=parameters, name=f"top/{build}", seed=seed, env=env)
    ran = tests_run(folder)
    assert case in ran, f"cocotb ran {sorted(ran)}, not {case}"


def tests_run(folder):
    item = os.environ["PYTEST_CURRENT_TEST"].rsplit(":", 1)[-1].split(" ")[0]
    tree = ElementTree.parse(folder / f"{item}.result.xml")
    return {case.get("name") for case in tree.iter("testcase")}
