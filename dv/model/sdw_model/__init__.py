"""Bit-true transaction model of Sundowner-AOA

Stage functions work on Python integers and return exactly what the unit's
ports carry.  ``rng(*names)`` gives the seeded generator every vector writer
uses, so a seed is a readable name (for example ``single_source_walk``) rather
than a number.
"""

import hashlib

import numpy as np


def seed_value(*names):
    """Map readable seed names to a 64-bit integer."""
    text = "/".join(str(name) for name in names)
    return int.from_bytes(hashlib.sha256(text.encode()).digest()[:8], "little")


def rng(*names):
    """Return a NumPy generator seeded from readable names."""
    return np.random.default_rng(seed_value(*names))
