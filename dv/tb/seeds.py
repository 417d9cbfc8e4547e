# =============================================================================
# seeds.py : fixed seeds and test parameters from the runner
# =============================================================================

import os
import random

DEFAULT_SEED = 1


def seed():
    """The seed of this run, as the runner set it."""
    return int(os.environ.get("ALM_SEED", os.environ.get("COCOTB_RANDOM_SEED", DEFAULT_SEED)))


def rng(salt=0):
    """A private generator, so that helpers do not disturb each other's draws."""
    return random.Random(seed() * 1_000_003 + salt)


def params():
    """Top-level parameters of this build, as NAME=VALUE from the test config."""
    values = {}
    for item in os.environ.get("ALM_PARAMS", "").split():
        name, _, value = item.partition("=")
        values[name] = int(value, 0) if value.lstrip("-").isdigit() or value.startswith("0x") else value
    return values


def param(name, default=None):
    return params().get(name, default)
