from pathlib import Path

import galois

import runner

SOURCES = ["rtl/common/mbst_pkg.sv", "rtl/common/mbst_ram_1p.sv", "rtl/resp/resp.f"]


def test_misr_polynomial_primitive():
    poly = galois.Poly.Degrees([64, 4, 3, 1, 0])
    assert poly.is_primitive()
    assert int(poly) & ((1 << 64) - 1) == 0x1B


def test_resp():
    runner.run(Path(__file__).with_name("tb_resp.py"), toplevel="mbst_resp", sources=SOURCES,
               name="lbist/resp")
