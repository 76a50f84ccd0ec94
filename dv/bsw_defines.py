"""Shared definitions as the build in use compiles them"""

import os

NARROW = "BSW_SEQ_NARROW"


def narrow_build():
    """Tell whether this run simulates the narrow fence numbers of the age builds."""
    return os.environ.get(NARROW) == "1"


def active_text(path):
    """Return the lines of an include file that the build compiles.

    Lines under `ifdef BSW_SEQ_NARROW are kept only in a narrow build, which sets BSW_SEQ_NARROW=1 in the
    environment of its simulation, and lines under its `else only in any other build.
    """
    defined = {NARROW} if narrow_build() else set()
    kept = []
    stack = []
    for line in path.read_text().splitlines():
        words = line.split()
        if words[:1] in (["`ifdef"], ["`ifndef"]):
            stack.append((words[1] in defined) == (words[0] == "`ifdef"))
        elif words[:1] == ["`else"]:
            stack[-1] = not stack[-1]
        elif words[:1] == ["`endif"]:
            stack.pop()
        elif all(stack):
            kept.append(line)
    return "\n".join(kept) + "\n"
