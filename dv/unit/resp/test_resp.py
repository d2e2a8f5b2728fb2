from pathlib import Path

import galois

import runner
from model import lbist

SOURCES = ["rtl/common/mbst_pkg.sv", "rtl/common/mbst_ram_1p.sv", "rtl/resp/resp.f"]


def test_misr_polynomial_primitive():
    poly = galois.Poly.Degrees(list(lbist.MISR_DEGREES))
    assert poly.is_primitive()
    assert int(poly) & lbist.MASK64 == lbist.MISR_FEEDBACK


def test_resp():
    runner.run(Path(__file__).with_name("tb_resp.py"), toplevel="mbst_resp", sources=SOURCES,
               name="lbist/resp")
