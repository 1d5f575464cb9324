"""Checks of the float front end against the bit-exact one."""

import pathlib
import sys

import numpy as np
import pytest

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))

import srdc_float as flt  # noqa: E402
import srdc_model as model  # noqa: E402


@pytest.mark.parametrize("mode", [flt.MODE_CONV, flt.MODE_SRTR, flt.MODE_DUAL])
def test_exact_stages_match_the_model(mode):
    rng = np.random.default_rng(40 + mode)
    length = 1500
    afe, _ = flt.chain_sector(mode, 30.0, length, 0.001, rng)
    cfg = flt.testbench_config(mode)
    want = model.frontend_sector(afe, cfg, mode, length)
    got = flt.float_frontend(afe, cfg, mode, length, fixed=flt.FE_STAGES)
    assert want["sync_found"] and got["sync_found"]
    assert got["ks"] == want["ks"]
    for key in ("x0", "x1", "erase"):
        assert np.array_equal(got[key], want[key])


# Conventional mode is left out because its timing loop loses lock at 0.1% on some seeds, in
# either model
@pytest.mark.parametrize("mode", [flt.MODE_SRTR, flt.MODE_DUAL])
def test_float_chain_decodes_like_the_fixed_one(mode):
    import design_tables

    tables = design_tables.load()
    bins = tables["sets"][{0: "conv", 1: "srtr", 2: "dual"}[mode]]["bins"]
    rng = np.random.default_rng(50 + mode)
    afe, data = flt.chain_sector(mode, 30.0, 2048, 0.001, rng)
    fixed, fixed_erased = flt.chain_errors(afe, data, mode, bins, 1, flt.CHAIN_STAGES)
    real, real_erased = flt.chain_errors(afe, data, mode, bins, 1, ())
    assert np.array_equal(fixed_erased, real_erased)
    assert real.sum() < 0.08 * data.size
    assert abs(int(fixed.sum()) - int(real.sum())) < 0.2 * real.sum() + 10


def test_float_ingress_follows_the_baseline():
    cfg = dict(model.FE_RESET, gain_shift=0)
    afe = np.full((2, 600, 4), 10, dtype=np.int64)
    afe[:, :, ::2] += 48
    afe[:, :, 1::2] -= 48
    z, flag = flt.float_ingress(afe, cfg, flt.MODE_DUAL)
    assert not flag.any()
    assert abs(z[0, -4:].mean()) < 1.0
