# ============================================================================
# __init__.py : cocotb environment of stl_top
# ============================================================================

from .bench import Bench, BenchError, KnownMiss, burst_pause, random_pause  # noqa: F401
from .scan import ScanStream, stream_with_scan  # noqa: F401
