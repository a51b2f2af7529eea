"""Double-precision transaction model of the Pyrolusite-RX receiver."""

from . import params

__all__ = ["params"]
