"""Base test and the cocotb entry that runs it."""

import os
import time
import traceback
from pathlib import Path

import cocotb
from pyuvm import uvm_root, uvm_test

from .coverage import export as export_coverage
from .env import LorEnv


class LorTest(uvm_test):
    """Runs body() under an objection and keeps its outcome for the cocotb test."""

    reduced = True

    def build_phase(self):
        self.env = LorEnv("env", self)
        self.error = None
        self.finished = False
        self.results = {}

    def end_of_elaboration_phase(self):
        self.env.reduced = self.reduced
        self.configure(self.env)

    def configure(self, env):
        pass

    async def body(self):
        raise NotImplementedError

    async def run_phase(self):
        self.raise_objection()
        try:
            await self.body()
            self.env.pins.check()
            self.finished = True
        except Exception as error:
            self.error = error
            self.logger.error("".join(traceback.format_exception(error)))
        finally:
            self.drop_objection()


async def run_uvm_test(test_class):
    start = time.monotonic()
    await uvm_root().run_test(test_class)
    test = uvm_root().uvm_test_top
    elapsed = time.monotonic() - start
    board = test.env.scoreboard
    cocotb.log.info(f"{test_class.__name__}: {board.windows_compared} windows compared, "
                    f"{board.reads_checked} reads, {board.writes_checked} writes and "
                    f"{board.coef_checked} coefficient accesses checked, "
                    f"{elapsed:.1f} s")
    for key, value in test.results.items():
        cocotb.log.info(f"  {key}: {value}")
    out_dir = Path(os.environ.get("LOR_COVERAGE_DIR", "."))
    # Seeds of one case share a build folder, so each keeps its own file
    seed = os.environ.get("LOR_RANDOM_SEED")
    name = test_class.__name__ + (f"_seed{seed}" if seed else "")
    export_coverage(out_dir / f"coverage_{name}.json")
    if test.error is not None:
        raise test.error
    assert test.finished, f"{test_class.__name__} did not finish"
    return test
