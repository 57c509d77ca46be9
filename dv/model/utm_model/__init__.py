# ============================================================================
# __init__.py
# Reference model package of the timer manager
# ============================================================================

from . import formats
from .formats import Geometry, Command, Response, Event, LeafEntry
from .model import UtmModel, ModelError
from .timebase import TimeBase
