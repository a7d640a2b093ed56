# ============================================================================
# __init__.py : transaction-level model of stl_top
# ============================================================================

from .fields import *  # noqa: F401,F403
from .hashes import FlowHash, flow_hash, flow_key, keys_for_buckets, pack_lookup, with_flags  # noqa: F401
from .stl_model import Build, StlModel  # noqa: F401
