# Engine testbench

from .env import Env, EnvConfig
from .dram import DramModel
from .regs import Registers, CommandError
from .upstream import Upstream

__all__ = ["Env", "EnvConfig", "DramModel", "Registers", "CommandError", "Upstream"]
