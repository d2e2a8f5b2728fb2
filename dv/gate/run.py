import argparse
import os
import sys
import time
import xml.etree.ElementTree as ElementTree
from pathlib import Path

from cocotb_tools import runner as cocotb_runner

ROOT = Path(__file__).resolve().parents[2]
HERE = Path(__file__).resolve().parent
CELL_MODELS = (
    "asap7sc7p5t_AO_RVT_TT_201020.v",
    "asap7sc7p5t_INVBUF_RVT_TT_201020.v",
    "asap7sc7p5t_OA_RVT_TT_201020.v",
    "asap7sc7p5t_SEQ_RVT_TT_220101.v",
    "asap7sc7p5t_SIMPLE_RVT_TT_201020.v",
    "empty.v",
)
TESTS = ("outputs_known_after_reset", "bypass_boot_and_id")


def main():
    parser = argparse.ArgumentParser(description="gate-level simulation of the synthesized mbst_top in Icarus")
    parser.add_argument("--netlist", type=Path, default=ROOT / "build/syn/mbst_top.v")
    parser.add_argument("--build-dir", type=Path, default=ROOT / "build/gate")
    parser.add_argument("--test", choices=TESTS, action="append", help="run only these tests")
    args = parser.parse_args()

    if "FLOW_HOME" not in os.environ:
        sys.exit("error: FLOW_HOME is not set")
    cells = Path(os.environ["FLOW_HOME"]) / "platforms/asap7/verilog/stdcell"
    sources = [args.netlist] + [cells / name for name in CELL_MODELS]
    sources += sorted((ROOT / "rtl/common/asap7_models").glob("*.sv"))
    missing = [str(source) for source in sources if not source.is_file()]
    if missing:
        sys.exit(f"error: missing {' '.join(missing)} (the netlist comes from make synth)")

    # The testbench environment and the reference model are imported by the test module.
    sys.path[:0] = [str(ROOT / "dv"), str(HERE)]
    os.environ["PATH"] = os.pathsep.join([str(Path(sys.executable).parent), os.environ["PATH"]])

    simulator = cocotb_runner.get_runner("icarus")
    began = time.monotonic()
    simulator.build(
        sources=sources,
        hdl_toplevel="mbst_top",
        build_dir=args.build_dir,
        timescale=("1ns", "1ps"),
    )
    print(f"gate: Icarus compile took {time.monotonic() - began:.0f} s")

    began = time.monotonic()
    tests = args.test or list(TESTS)
    try:
        results = simulator.test(
            test_module="gate_top",
            hdl_toplevel="mbst_top",
            testcase=tests,
            test_dir=args.build_dir,
            seed=1,
        )
    except RuntimeError as error:
        print(f"gate: simulator failed: {error}")
        results = args.build_dir / "no-results"
    print(f"gate: simulation took {time.monotonic() - began:.0f} s")

    # a test that did not report counts as failed
    passed = set()
    cases = ElementTree.parse(results).getroot().iter("testcase") if Path(results).is_file() else []
    for case in cases:
        if case.find("failure") is None and case.find("error") is None and case.find("skipped") is None:
            passed.add(case.get("name"))
    for name in tests:
        print(f"gate: {name} {'PASS' if name in passed else 'FAIL'}")
    sys.exit(0 if all(name in passed for name in tests) else 1)


if __name__ == "__main__":
    main()
