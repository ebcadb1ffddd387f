"""Top-level cocotb and pyuvm testbench of lor_top."""

from .apb import ApbItem
from .base_test import LorTest, run_uvm_test
from .env import LorEnv
from .sources import ChannelSource, ClipBursts, RandomSource

__all__ = ["ApbItem", "ChannelSource", "ClipBursts", "LorEnv", "LorTest", "RandomSource",
           "run_uvm_test"]
