# ============================================================================
# cover.py : records the plan's cover points that a run reached
# ============================================================================

import os
from pathlib import Path

COVER_FILE = "cover_points.txt"


def reached(point):
    """Record a cover point of the verification plan, by its name in the plan's table.

    Call it only after the test has checked that the point was reached.
    """
    folder = os.environ.get("STL_WORKDIR")
    if not folder:
        return
    with open(Path(folder) / COVER_FILE, "a") as handle:
        handle.write(point.strip() + "\n")
