"""Protocol agents of the tiles around a memory tile: caching tiles, DMA requesters and the checks on them."""

from .agents_cache import CachingAgent, LineState  # noqa: F401
from .agents_dma import DmaAgent  # noqa: F401
from .agents_memory import AxiMemory  # noqa: F401
from .agents_network import UnorderedNetwork  # noqa: F401
from .agents_scoreboard import Scoreboard  # noqa: F401
