"""Seeded top-level cases, one cocotb test per seed listed in a case file."""

import sys
from pathlib import Path

import cocotb

CASE_FILES = Path(__file__).resolve().parents[1] / "tests" / "cases"


def listed_seeds(file_name):
    """Seeds of a file in dv/tests/cases, one a line, # starting a comment."""
    lines = (CASE_FILES / file_name).read_text().splitlines()
    seeds = (line.partition("#")[0].strip() for line in lines)
    return [int(seed) for seed in seeds if seed]


def seeded(file_name):
    """Turn `async def <stem>(dut, seed)` into a cocotb test `<stem>_<seed>` for every seed of the file.

    test_top.py reads the same file, so a seed added there becomes a pytest item
    of its own and a seed taken out loses its item.
    """

    def expand(function):
        module = vars(sys.modules[function.__module__])
        for seed in listed_seeds(file_name):
            name = f"{function.__name__}_{seed}"
            assert name not in module, f"{name} is defined twice"
            module[name] = cocotb.test(one_seed(function, seed, name))
        return function

    return expand


def one_seed(function, seed, name):
    async def case(dut):
        await function(dut, seed)

    # cocotb names a test, and the runner selects it, by these
    case.__name__ = case.__qualname__ = name
    case.__module__ = function.__module__
    case.__doc__ = function.__doc__
    return case
