"""Constrained-random mix at the top level."""

import os

import cocotb
import pytest

from sk_tb.mix import PROFILES, Mix
from sk_tb.runner import DEFAULT_BUILD, SMALL_BUILD, run_cocotb

BUILDS = {"default": DEFAULT_BUILD, "small": SMALL_BUILD}
CI_SEEDS = (1, 2)

# Hostile seeds of make test, on the default build only
HOSTILE_CI_SEEDS = (101, 102)

# Regression seeds run three times the steps of a CI seed unless SK_REGRESS_SCALE says otherwise
REGRESS_SCALE = 3


@cocotb.test()
async def mix(dut):
    run = Mix(dut)
    try:
        await run.start()
        await run.run()
    finally:
        run.write_trace()


def profile_plusargs(profile):
    return [] if profile == "default" else [f"+sk_mix_profile={profile}"]


def regress_cases():
    """Seeds for make regress: SK_REGRESS_SEEDS seeds from SK_REGRESS_FIRST on every build in SK_REGRESS_BUILDS, of profile SK_REGRESS_PROFILE."""
    count = int(os.environ.get("SK_REGRESS_SEEDS", "0"))
    first = int(os.environ.get("SK_REGRESS_FIRST", "1"))
    builds = os.environ.get("SK_REGRESS_BUILDS", "default small").split()
    profile = os.environ.get("SK_REGRESS_PROFILE", "default")
    prefix = "" if profile == "default" else f"{profile}-"
    return [pytest.param(profile, name, seed, id=f"{prefix}{name}-seed{seed}") for name in builds for seed in range(first, first + count)]


@pytest.mark.sim
@pytest.mark.parametrize("build, seed", [pytest.param(name, seed, id=f"{name}-seed{seed}") for name in BUILDS for seed in CI_SEEDS])
def test_mix(build, seed):
    run_cocotb("test_mix", BUILDS[build], testcase="mix", seed=seed)


@pytest.mark.sim
@pytest.mark.parametrize("seed", HOSTILE_CI_SEEDS, ids=lambda seed: f"default-seed{seed}")
def test_mix_hostile(seed):
    run_cocotb("test_mix", DEFAULT_BUILD, testcase="mix", seed=seed, plusargs=profile_plusargs("hostile"))


# Collect the regression seeds only when asked, so that CI runs the fixed seeds alone
if regress_cases():

    @pytest.mark.sim
    @pytest.mark.parametrize("profile, build, seed", regress_cases())
    def test_mix_regress(profile, build, seed):
        steps = PROFILES[profile].steps if build == "default" else PROFILES[profile].small_steps
        steps *= int(os.environ.get("SK_REGRESS_SCALE", REGRESS_SCALE))
        run_cocotb("test_mix", BUILDS[build], testcase="mix", seed=seed, plusargs=[f"+sk_mix_steps={steps}", *profile_plusargs(profile)])
