"""Transaction-level reference model of the memory tile's home agent."""

from .home_core import (  # noqa: F401
    Action,
    DramAccess,
    ErrorReport,
    HomeConfig,
    HomeModel,
    HomeModelError,
)
