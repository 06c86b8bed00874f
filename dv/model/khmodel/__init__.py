from . import packet, regs
from .nic import LARGE, SMALL, Build, Launch, ModelError, NicModel
from .scoreboard import Scoreboard

__all__ = ["Build", "LARGE", "Launch", "ModelError", "NicModel", "SMALL", "Scoreboard", "packet", "regs"]
